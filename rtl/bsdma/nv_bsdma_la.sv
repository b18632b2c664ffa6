module nv_bsdma_la (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_rec_valid,
    output logic                   o_rec_ready,
    input  nv_bsdma_pkg::nal_rec_t i_rec,
    output logic                   o_la_valid,
    input  logic                   i_la_ready,
    output nv_pkg::lookahead_t     o_la
);

  import nv_pkg::*;
  import nv_bsdma_pkg::*;

  localparam int unsigned CAPTURE = 10;
  localparam int unsigned GOT_W = $clog2(CAPTURE + 1);

  logic                      active_r;
  logic       [   GOT_W-1:0] got_r;
  logic       [         7:0] capture_r  [CAPTURE];
  logic       [OFFSET_W-1:0] offset_r;
  job_t                      job_r;

  logic       [         7:0] capture_nxt[CAPTURE];
  logic       [   GOT_W-1:0] got_nxt;
  logic       [         5:0] nal_type;
  logic                      vcl;
  logic                      finish;
  logic                      push;
  logic                      push_ready;
  lookahead_t                push_rec;
  logic                      take;
  logic       [         1:0] out_count;

  // header bytes and the first eight RBSP bytes of the NAL unit
  always_comb begin
    for (int k = 0; k < CAPTURE; k++) begin
      capture_nxt[k] = capture_r[k];
    end
    got_nxt = got_r;
    if (active_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (3'(lane) < i_rec.count && 32'(got_r) + 32'(lane) < CAPTURE) begin
          capture_nxt[32'(got_r)+32'(lane)] = i_rec.bytes[8*lane+:8];
        end
      end
      got_nxt = 32'(got_r) + 32'(i_rec.count) > CAPTURE ? GOT_W'(CAPTURE) : got_r + GOT_W'(i_rec.count);
    end
  end

  // every VCL type (0 to 31, reserved ones and any layer included), as the header parser pops them
  assign nal_type = capture_nxt[0][6:1];
  assign vcl      = nal_type <= 6'd31;
  assign finish   = active_r && (got_nxt == GOT_W'(CAPTURE) || i_rec.close);
  assign push     = i_rec_valid && ((finish && got_nxt != '0 && vcl) || i_rec.job_end);

  always_comb begin
    push_rec            = '0;
    push_rec.job_end    = i_rec.job_end;
    push_rec.job        = i_rec.job_end ? i_rec.job : job_r;
    push_rec.nal_type   = i_rec.job_end ? '0 : nal_type;
    push_rec.nal_offset = i_rec.job_end ? '0 : offset_r;
    if (!i_rec.job_end) begin
      for (int k = 0; k < 8; k++) begin
        push_rec.header_bits[63-8*k-:8] = 32'(got_nxt) > k + 2 ? capture_nxt[k+2] : 8'h00;
      end
    end
  end

  assign o_rec_ready = push_ready || !push;
  assign take        = i_rec_valid && o_rec_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      got_r    <= '0;
    end else if (take) begin
      if (i_rec.open) begin
        active_r <= 1'b1;
        got_r    <= '0;
      end else begin
        if (finish) begin
          active_r <= 1'b0;
        end
        got_r <= got_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      for (int k = 0; k < CAPTURE; k++) begin
        capture_r[k] <= i_rec.open ? 8'h00 : capture_nxt[k];
      end
      if (i_rec.open) begin
        offset_r <= i_rec.nal_offset;
        job_r    <= i_rec.job;
      end
    end
  end

  nv_fifo #(
      .WIDTH($bits(lookahead_t)),
      .DEPTH(2)
  ) u_out (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(push),
      .o_push_ready(push_ready),
      .i_push_data(push_rec),
      .o_pop_valid(o_la_valid),
      .i_pop_ready(i_la_ready),
      .o_pop_data(o_la),
      .o_count(out_count)
  );

  logic unused_bits;
  assign unused_bits = ^{i_rec.epb, i_rec.pending_zeros, out_count};

`ifndef SYNTHESIS
  property p_capture_bound;
    @(posedge i_clk) disable iff (!i_rst_n) got_r <= GOT_W'(CAPTURE);
  endproperty
  assert property (p_capture_bound);

  property p_no_lost_record;
    @(posedge i_clk) disable iff (!i_rst_n) push && take |-> push_ready;
  endproperty
  assert property (p_no_lost_record);
`endif

endmodule
