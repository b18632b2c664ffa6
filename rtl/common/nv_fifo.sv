module nv_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push_valid,
    output logic                       o_push_ready,
    input  logic [          WIDTH-1:0] i_push_data,
    output logic                       o_pop_valid,
    input  logic                       i_pop_ready,
    output logic [          WIDTH-1:0] o_pop_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] store_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  // a full FIFO takes no push, even with a pop in the same cycle, and nothing moves in reset
  assign o_push_ready = i_rst_n && count_r != COUNT_W'(DEPTH);
  assign o_pop_valid  = i_rst_n && count_r != '0;
  assign o_count      = count_r;

  assign push         = i_push_valid && o_push_ready;
  assign pop          = i_pop_ready && o_pop_valid;

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push) begin
      wr_ptr_nxt = wr_ptr_r == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = rd_ptr_r == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // storage is datapath and is not reset
  // entries are selected by compare so that no index passes the end of a depth that is not a power of two
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && wr_ptr_r == PTR_W'(i)) begin
        store_r[i] <= i_push_data;
      end
    end
  end

  always_comb begin
    o_pop_data = store_r[0];
    for (int i = 1; i < DEPTH; i++) begin
      if (rd_ptr_r == PTR_W'(i)) begin
        o_pop_data = store_r[i];
      end
    end
  end

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH);
  endproperty
  assert property (p_no_overflow);

  property p_pointers_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) int'(wr_ptr_r) < DEPTH && int'(rd_ptr_r) < DEPTH;
  endproperty
  assert property (p_pointers_in_range);

  property p_hold_valid;
    @(posedge i_clk) disable iff (!i_rst_n) (o_pop_valid && !i_pop_ready) |=> o_pop_valid;
  endproperty
  assert property (p_hold_valid);
`endif

endmodule
