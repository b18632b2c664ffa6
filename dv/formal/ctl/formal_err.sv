module formal_err (
  input logic                              i_clk,
  input logic [1:0]                        i_event_valid,
  input nv_pkg::err_class_e [1:0]          i_event_class,
  input logic                              i_pop
);

  localparam int unsigned SOURCES = 2;
  localparam int unsigned DEPTH   = 2;
  // events held at once: two per source queue, and the record stage
  localparam int unsigned QUIET   = 2 * SOURCES + 4;
  // events in one run, so that no count wraps and the proof is unbounded in time
  localparam int unsigned EVENTS  = 8;

  logic       rst_n;
  logic       init_r = 1'b1;
  logic       head_valid;
  logic [6*32-1:0] head;
  logic [1:0] count;
  logic       recorded;
  logic [3:0] dropped;
  logic       fatal;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end
  assign rst_n = !init_r;

  // each event carries its source and its sequence number in that source in the NAL offset
  logic [7:0] offered_r[SOURCES];
  nv_pkg::err_event_t [SOURCES-1:0] events;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      events[s]            = '0;
      events[s].err_class  = i_event_class[s];
      events[s].nal_offset = {8'(s), 16'd0, offered_r[s]};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n) begin
        offered_r[s] <= '0;
      end else if (i_event_valid[s]) begin
        offered_r[s] <= offered_r[s] + 1'b1;
      end
    end
  end

  // class of each event, to check the record's contents
  nv_pkg::err_class_e class_r[SOURCES][EVENTS];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (i_event_valid[s]) begin
        class_r[s][offered_r[s][2:0]] <= i_event_class[s];
      end
    end
  end

  // events neither recorded nor dropped yet, records not yet read, cycles without events
  logic [3:0] offered_total_r;
  logic [4:0] unsettled_r;
  logic [2:0] held_r;
  logic [3:0] quiet_r;
  logic [1:0] offered_now;
  logic       popping;

  always_comb begin
    offered_now = '0;
    for (int s = 0; s < SOURCES; s++) begin
      offered_now = offered_now + 2'(i_event_valid[s]);
    end
  end

  assign popping = i_pop && head_valid;

  always_comb begin
    assume (5'(offered_total_r) + 5'(offered_now) <= 5'(EVENTS));
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      offered_total_r <= '0;
      unsettled_r     <= '0;
      held_r          <= '0;
      quiet_r         <= '0;
    end else begin
      offered_total_r <= offered_total_r + 4'(offered_now);
      unsettled_r     <= unsettled_r + 5'(offered_now) - 5'(recorded) - 5'(dropped);
      held_r          <= held_r + 3'(recorded) - 3'(popping);
      quiet_r         <= offered_now != '0 ? '0 : (quiet_r == 4'hf ? quiet_r : quiet_r + 1'b1);
    end
  end

  // the last sequence number read per source
  logic [7:0] head_source;
  logic [7:0] head_offset_source;
  logic [7:0] head_sequence;
  logic       read_seen_r[SOURCES];
  logic [7:0] read_last_r[SOURCES];

  assign head_source        = head[31:24];
  assign head_offset_source = head[4*32+24 +: 8];
  assign head_sequence      = head[4*32 +: 8];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!rst_n) begin
        read_seen_r[s] <= 1'b0;
      end else if (popping && head_source == 8'(s)) begin
        read_seen_r[s] <= 1'b1;
        read_last_r[s] <= head_sequence;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // nothing recorded or dropped that was not offered, and every event settled once the sources are quiet
      a_no_excess: assert (!unsettled_r[4]);
      a_settled: assert (quiet_r < 4'(QUIET) || unsettled_r == '0);
      // the FIFO holds every recorded record not yet read
      a_count: assert (3'(count) == held_r + 3'(recorded));
    end
    if (rst_n && popping) begin
      a_source: assert (head_source == head_offset_source && head_source < 8'(SOURCES));
      a_class: assert (head[4:1] == 4'(class_r[head_source[1:0]][head_sequence[2:0]]));
      a_offered: assert (head_sequence < offered_r[head_source[1:0]]);
      // in order per source, so never twice
      a_order: assert (!read_seen_r[head_source[1:0]] || head_sequence > read_last_r[head_source[1:0]]);
    end
  end

  // depth reached: the FIFO full with a record dropped, and a queue overflow
  always_comb begin
    if (rst_n) begin
      c_fifo_drop: cover (count == 2'(DEPTH) && dropped != '0 && popping);
      c_two_sources: cover (popping && head_source == 8'd1 && read_seen_r[0] && read_last_r[0] == 8'd1);
    end
  end

  nv_ctl_err #(
    .SOURCES(SOURCES),
    .DEPTH(DEPTH)
  ) u_err (
    .i_clk(i_clk),
    .i_rst_n(rst_n),
    .i_event_valid(i_event_valid),
    .i_event(events),
    .i_lost('0),
    .i_lost_job('0),
    .i_slot_stream('0),
    .i_slot_tag('0),
    .i_slot_poc('0),
    .i_pop(i_pop),
    .o_head_valid(head_valid),
    .o_head(head),
    .o_count(count),
    .o_recorded(recorded),
    .o_dropped(dropped),
    .o_job_errors(),
    .o_job_bus(),
    .o_busy(),
    .o_fatal(fatal)
  );

endmodule
