module nv_hdr_idq
  import nv_pkg::*;
#(
  parameter int unsigned DEPTH = 512
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_push,
  input  pic_id_t                     i_push_id,
  output logic                        o_valid,
  output pic_id_t                     o_id,
  input  logic                        i_pop,
  output logic [$clog2(DEPTH+1)-1:0]  o_count
);

  localparam int unsigned PTR_W   = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [PTR_W-1:0]   wr_ptr_r;
  logic [PTR_W-1:0]   wr_ptr_nxt;
  logic [PTR_W-1:0]   rd_ptr_r;
  logic [PTR_W-1:0]   rd_ptr_nxt;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] stored_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               read_pending_r;
  logic               read_pending_nxt;
  logic               head_valid_r;
  logic               head_valid_nxt;
  pic_id_t            head_r;
  pic_id_t            head_nxt;
  logic               read;
  pic_id_t            rd_data;

  // the head is either held or arriving from the RAM, never both
  assign o_valid = head_valid_r || read_pending_r;
  assign o_id    = read_pending_r ? rd_data : head_r;
  assign o_count = count_r;
  assign read    = stored_r != '0 && (!o_valid || i_pop);

  always_comb begin
    wr_ptr_nxt       = wr_ptr_r;
    rd_ptr_nxt       = rd_ptr_r;
    stored_nxt       = stored_r;
    count_nxt        = count_r;
    read_pending_nxt = read;
    head_valid_nxt   = head_valid_r;
    head_nxt         = head_r;

    if (i_push) begin
      wr_ptr_nxt = wr_ptr_r == PTR_W'(DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
    end
    if (read) begin
      rd_ptr_nxt = rd_ptr_r == PTR_W'(DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
    end
    stored_nxt = stored_r + COUNT_W'(i_push) - COUNT_W'(read);
    count_nxt  = count_r + COUNT_W'(i_push) - COUNT_W'(i_pop && o_valid);

    if (read_pending_r && !i_pop) begin
      head_valid_nxt = 1'b1;
      head_nxt       = rd_data;
    end else if (i_pop) begin
      head_valid_nxt = 1'b0;
    end
  end

  nv_ram_1r1w #(
    .WIDTH(PIC_ID_W),
    .DEPTH(DEPTH)
  ) u_ram (
    .i_clk(i_clk),
    .i_rd_en(read),
    .i_rd_addr(rd_ptr_r),
    .o_rd_data(rd_data),
    .i_wr_en(i_push),
    .i_wr_addr(wr_ptr_r),
    .i_wr_data(i_push_id)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      stored_r       <= '0;
      count_r        <= '0;
      read_pending_r <= 1'b0;
      head_valid_r   <= 1'b0;
    end else begin
      wr_ptr_r       <= wr_ptr_nxt;
      rd_ptr_r       <= rd_ptr_nxt;
      stored_r       <= stored_nxt;
      count_r        <= count_nxt;
      read_pending_r <= read_pending_nxt;
      head_valid_r   <= head_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
  end

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_r != COUNT_W'(DEPTH);
  endproperty
  assert property (p_no_overflow);

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty
  assert property (p_pop_valid);

  property p_one_head;
    @(posedge i_clk) disable iff (!i_rst_n) !(head_valid_r && read_pending_r);
  endproperty
  assert property (p_one_head);

  property p_count_agrees;
    @(posedge i_clk) disable iff (!i_rst_n) count_r == stored_r + COUNT_W'(o_valid);
  endproperty
  assert property (p_count_agrees);
`endif

endmodule
