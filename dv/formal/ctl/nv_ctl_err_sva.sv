module nv_ctl_err_sva
  import nv_pkg::*;
#(
  parameter int unsigned SOURCES = 14
) (
  input logic                      i_clk,
  input logic                      i_rst_n,
  input logic [SOURCES-1:0]        i_event_valid,
  input err_event_t [SOURCES-1:0]  i_event,
  input logic                      i_pop,
  input logic                      o_head_valid,
  input logic [6*32-1:0]           o_head,
  input logic                      o_recorded,
  input logic [3:0]                o_dropped
);

  // events held at once: two per source queue, and the record stage
  localparam int unsigned QUIET = 2 * SOURCES + 4;

  typedef struct packed {
    err_class_e err_class;
    logic [7:0] detail;
    ctb_addr_t  slice_addr;
    ctb_addr_t  ctb_addr;
    logic [OFFSET_W-1:0] nal_offset;
    logic [BITPOS_W-1:0] bit_offset;
  } seen_t;

  function automatic seen_t of_event(input err_event_t event_in);
    return '{event_in.err_class, event_in.detail, event_in.slice_addr, event_in.ctb_addr, event_in.nal_offset,
             event_in.bit_offset};
  endfunction

  function automatic seen_t of_record(input logic [6*32-1:0] record);
    return '{err_class_e'(record[4:1]), record[23:16], record[111:96], record[127:112], record[159:128],
             record[191:160]};
  endfunction

  // events of each source not yet read, oldest first; a record read skips events that were dropped
  seen_t       waiting[SOURCES][$];
  int unsigned offered;
  int unsigned recorded;
  int unsigned dropped;
  int unsigned skipped;
  int unsigned quiet;
  logic        read_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SOURCES; s++) begin
        waiting[s].delete();
      end
      offered  <= 0;
      recorded <= 0;
      dropped  <= 0;
      skipped  <= 0;
      quiet    <= 0;
      read_ok  <= 1'b1;
    end else begin
      read_ok <= 1'b1;
      if (i_pop && o_head_valid) begin
        automatic int unsigned source = int'(o_head[31:24]);
        automatic seen_t record = of_record(o_head);
        automatic int unsigned skip = 0;
        if (source >= SOURCES) begin
          read_ok <= 1'b0;
        end else begin
          while (waiting[source].size() != 0 && waiting[source][0] != record) begin
            void'(waiting[source].pop_front());
            skip++;
          end
          if (waiting[source].size() == 0) begin
            read_ok <= 1'b0;
          end else begin
            void'(waiting[source].pop_front());
          end
          skipped <= skipped + skip;
        end
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (i_event_valid[s]) begin
          waiting[s].push_back(of_event(i_event[s]));
        end
      end
      offered  <= offered + $countones(i_event_valid);
      recorded <= recorded + 32'(o_recorded);
      dropped  <= dropped + 32'(o_dropped);
      quiet    <= i_event_valid != '0 ? 0 : quiet + 1;
    end
  end

  // every record read is an event of its source, after the last one read from it, so never twice
  a_read_order: assert property (@(posedge i_clk) disable iff (!i_rst_n) read_ok);
  // nothing recorded or dropped that was not offered, and every event settled once the sources are quiet
  a_no_excess: assert property (@(posedge i_clk) disable iff (!i_rst_n) recorded + dropped <= offered);
  a_settled: assert property (@(posedge i_clk) disable iff (!i_rst_n)
      quiet >= QUIET |-> recorded + dropped == offered);
  a_skipped_dropped: assert property (@(posedge i_clk) disable iff (!i_rst_n) skipped <= dropped);

endmodule

bind nv_ctl_err nv_ctl_err_sva #(.SOURCES(SOURCES)) u_err_sva (.*);
