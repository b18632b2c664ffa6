module nv_intra_queue #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 64
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_push_valid,
  output logic                       o_push_ready,
  input  logic [WIDTH-1:0]           i_push_data,
  output logic                       o_pop_valid,
  input  logic                       i_pop_ready,
  output logic [WIDTH-1:0]           o_pop_data,
  output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W      = $clog2(DEPTH);
  localparam int unsigned COUNT_W    = $clog2(DEPTH + 1);
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_W     = $clog2(HEAD_DEPTH + 1);

  logic [PTR_W-1:0]   wr_ptr_r;
  logic [PTR_W-1:0]   rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] stored_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               read_pending_r;
  logic               push;
  logic               pop;
  logic               bypass;
  logic               store;
  logic               fetch;
  logic [WIDTH-1:0]   ram_data;

  // head entries in registers
  logic               head_push;
  logic               head_ready;
  logic [WIDTH-1:0]   head_data;
  logic [HEAD_W-1:0]  head_count;

  // every decision below is taken from registers, so the consumer's pop reaches neither the RAM nor the ready
  assign o_push_ready = i_rst_n && count_r != COUNT_W'(DEPTH);
  assign o_count      = count_r;
  assign push         = i_push_valid && o_push_ready;
  assign pop          = i_pop_ready && o_pop_valid;

  // a record goes straight to the head entries while nothing older waits in the RAM or its read
  assign bypass = stored_r == '0 && !read_pending_r && head_count != HEAD_W'(HEAD_DEPTH);
  assign store  = push && !bypass;

  // read ahead while the head entries have room for the word in flight
  assign fetch  = stored_r != '0 && 32'(head_count) + 32'(read_pending_r) < HEAD_DEPTH;

  assign head_push = read_pending_r || (push && bypass);
  assign head_data = read_pending_r ? ram_data : i_push_data;

  nv_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_store (
    .i_clk(i_clk),
    .i_rd_en(fetch),
    .i_rd_addr(rd_ptr_r),
    .o_rd_data(ram_data),
    .i_wr_en(store),
    .i_wr_addr(wr_ptr_r),
    .i_wr_data(i_push_data)
  );

  nv_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(HEAD_DEPTH)
  ) u_head (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(head_push),
    .o_push_ready(head_ready),
    .i_push_data(head_data),
    .o_pop_valid(o_pop_valid),
    .i_pop_ready(i_pop_ready),
    .o_pop_data(o_pop_data),
    .o_count(head_count)
  );

  always_comb begin
    stored_nxt = stored_r;
    count_nxt  = count_r;
    if (store && !fetch) begin
      stored_nxt = stored_r + 1'b1;
    end else if (fetch && !store) begin
      stored_nxt = stored_r - 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      stored_r       <= '0;
      count_r        <= '0;
      read_pending_r <= 1'b0;
    end else begin
      if (store) begin
        wr_ptr_r <= wr_ptr_r == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      end
      if (fetch) begin
        rd_ptr_r <= rd_ptr_r == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      end
      stored_r       <= stored_nxt;
      count_r        <= count_nxt;
      read_pending_r <= fetch;
    end
  end

`ifndef SYNTHESIS
  property p_count_split;
    @(posedge i_clk) disable iff (!i_rst_n)
      count_r == stored_r + COUNT_W'(read_pending_r) + COUNT_W'(head_count);
  endproperty
  assert property (p_count_split);

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH);
  endproperty
  assert property (p_count_bound);

  property p_head_room;
    @(posedge i_clk) disable iff (!i_rst_n) head_push |-> head_ready;
  endproperty
  assert property (p_head_room);

  property p_pointers_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) int'(wr_ptr_r) < DEPTH && int'(rd_ptr_r) < DEPTH;
  endproperty
  assert property (p_pointers_in_range);
`endif

endmodule
