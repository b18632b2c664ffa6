module nv_bsdma_beatq #(
    parameter int unsigned DEPTH = 32
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_push,
    input  nv_bsdma_pkg::beat_t                       i_push_beat,
    output logic                                      o_pop_valid,
    input  logic                                      i_pop,
    output nv_bsdma_pkg::beat_t                       o_pop_beat,
    output logic                [$clog2(DEPTH+1)-1:0] o_count
);

  import nv_bsdma_pkg::*;

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WIDTH = $bits(beat_t);

  logic  [  PTR_W-1:0] wr_ptr_r;
  logic  [  PTR_W-1:0] rd_ptr_r;
  logic  [COUNT_W-1:0] ram_count_r;
  logic  [COUNT_W-1:0] ram_count_nxt;
  logic  [COUNT_W-1:0] count_r;
  logic  [COUNT_W-1:0] count_nxt;
  logic                read_pending_r;
  logic                rd_en;
  logic  [  WIDTH-1:0] rd_data;

  // two output registers behind the one-cycle RAM read, the head always in the first
  beat_t               out_beat_r     [2];
  beat_t               rd_beat;
  logic  [        1:0] out_count_r;
  logic  [        1:0] out_count_nxt;
  logic                pop;

  assign pop         = i_pop && o_pop_valid;
  assign o_pop_valid = out_count_r != 2'd0;
  assign o_pop_beat  = out_beat_r[0];
  assign rd_beat     = beat_t'(rd_data);
  assign o_count     = count_r;

  // read ahead while the output registers have room for the word in flight
  always_comb begin
    rd_en = ram_count_r != '0 && (32'(out_count_r) + 32'(read_pending_r) - 32'(pop)) < 32'd2;
  end

  always_comb begin
    ram_count_nxt = ram_count_r + COUNT_W'(i_push) - COUNT_W'(rd_en);
    count_nxt     = count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    out_count_nxt = out_count_r + 2'(read_pending_r) - 2'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      ram_count_r    <= '0;
      count_r        <= '0;
      read_pending_r <= 1'b0;
      out_count_r    <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_r <= rd_ptr_r == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      end
      ram_count_r    <= ram_count_nxt;
      count_r        <= count_nxt;
      read_pending_r <= rd_en;
      out_count_r    <= out_count_nxt;
    end
  end

  // a pop moves the second entry up, and the word read last cycle lands behind the entry still held
  always_ff @(posedge i_clk) begin
    if (pop && out_count_r[1]) begin
      out_beat_r[0] <= out_beat_r[1];
    end else if (read_pending_r && (pop || out_count_r == 2'd0)) begin
      out_beat_r[0] <= rd_beat;
    end
    if (read_pending_r && (pop ? out_count_r[1] : out_count_r[0])) begin
      out_beat_r[1] <= rd_beat;
    end
  end

  nv_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_rd_en(rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data),
      .i_wr_en(i_push),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(WIDTH'(i_push_beat))
  );

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_push && count_r == COUNT_W'(DEPTH));
  endproperty
  assert property (p_no_overflow);

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
      count_r == ram_count_r + COUNT_W'(read_pending_r) + COUNT_W'(out_count_r);
  endproperty
  assert property (p_count_bound);

  property p_out_bound;
    @(posedge i_clk) disable iff (!i_rst_n) out_count_r <= 2'd2;
  endproperty
  assert property (p_out_bound);
`endif

endmodule
