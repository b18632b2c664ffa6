module nv_intra_tu
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_start_issue,
  input  logic                 i_start_recon,
  input  logic                 i_flush,
  // block, stable until its last beat is written
  input  tu_kind_e             i_kind,
  input  comp_e                i_plane,
  input  logic [5:0]           i_px,
  input  logic [5:0]           i_py,
  input  logic [2:0]           i_log2,
  input  logic [5:0]           i_mode,
  input  logic                 i_zero,
  input  logic [3:0]           i_bit_depth,
  input  logic [64:0][SW-1:0]  i_top,
  input  logic [64:0][SW-1:0]  i_left,
  input  logic [31:0][SW-1:0]  i_neg,
  input  logic [SW-1:0]        i_dc,
  // residual rows
  input  logic                 i_resid_valid,
  input  logic [8*RESID_W-1:0] i_resid,
  output logic                 o_resid_pop,
  // inter prediction read from the CTB buffer, answered in the next cycle
  output logic                 o_rd_en,
  output logic [5:0]           o_rd_x,
  output logic [5:0]           o_rd_y,
  input  logic [7:0][SW-1:0]   i_rd_data,
  // reconstructed rows into the CTB buffer
  output logic                 o_wr_en,
  output logic [5:0]           o_wr_x,
  output logic [5:0]           o_wr_y,
  output logic [7:0][SW-1:0]   o_wr_data,
  output logic                 o_last,
  output logic                 o_wants_resid,
  output logic                 o_idle
);

  localparam int unsigned PREDQ_DEPTH = 8;
  localparam int unsigned CREDIT_W    = $clog2(PREDQ_DEPTH + 1);

  typedef logic [SW-1:0] pix_t;

  logic [7:0]  tu_beats;
  logic [1:0]  tu_seg_max;

  assign tu_beats   = i_log2 == 3'd2 ? 8'd4 : 8'(1 << (2 * i_log2 - 3));
  assign tu_seg_max = i_log2 <= 3'd3 ? 2'd0 : 2'((1 << (i_log2 - 3)) - 1);

  // prediction beats: intra predictor or a read of the inter prediction

  logic        issue_active_r;
  logic [4:0]  issue_row_r;
  logic [1:0]  issue_seg_r;
  logic        issue;
  logic        issue_last;
  logic [CREDIT_W-1:0] credit_r;
  logic        inter_read_r;
  logic        pred_out_valid;
  pix_t [7:0]  pred_out;
  logic        pred_queue_push;
  pix_t [7:0]  pred_queue_data;
  logic        pred_queue_ready;
  logic        pred_queue_valid;
  logic        pred_queue_pop;
  pix_t [7:0]  pred_queue_head;
  logic [$clog2(PREDQ_DEPTH+1)-1:0] pred_queue_count;

  assign issue      = issue_active_r && credit_r != '0;
  assign issue_last = issue && issue_row_r == 5'((1 << i_log2) - 1) && issue_seg_r == tu_seg_max;

  nv_intra_pred #(
    .SW(SW)
  ) u_pred (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_issue(issue && i_kind == KIND_INTRA),
    .i_row(issue_row_r),
    .i_segment(issue_seg_r),
    .i_plane(i_plane),
    .i_log2(i_log2),
    .i_mode(i_mode),
    .i_bit_depth(i_bit_depth),
    .i_top(i_top),
    .i_left(i_left),
    .i_neg(i_neg),
    .i_dc(i_dc),
    .o_valid(pred_out_valid),
    .o_pred(pred_out)
  );

  // a new prediction beat goes straight to reconstruction when the queue is empty
  logic        pred_new;
  pix_t [7:0]  pred_new_data;
  logic        pred_avail;
  pix_t [7:0]  pred_beat;
  logic        pred_take;

  assign pred_new      = pred_out_valid || inter_read_r;
  assign pred_new_data = pred_out_valid ? pred_out : i_rd_data;
  assign pred_avail    = pred_queue_valid || pred_new;
  assign pred_beat     = pred_queue_valid ? pred_queue_head : pred_new_data;
  assign pred_queue_push    = pred_new && !(pred_take && !pred_queue_valid);
  assign pred_queue_data    = pred_new_data;

  nv_fifo #(
    .WIDTH(8 * SW),
    .DEPTH(PREDQ_DEPTH)
  ) u_pred_queue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(pred_queue_push),
    .o_push_ready(pred_queue_ready),
    .i_push_data(pred_queue_data),
    .o_pop_valid(pred_queue_valid),
    .i_pop_ready(pred_queue_pop),
    .o_pop_data(pred_queue_head),
    .o_count(pred_queue_count)
  );

  // reconstruction: prediction plus residual, or PCM samples, into the CTB buffer

  logic        recon_active_r;
  logic [7:0]  recon_beat_r;
  logic [4:0]  recon_row_r;
  logic [1:0]  recon_seg_r;
  logic        recon_fire;
  logic        recon_last;
  logic        recon_need_pred;
  logic        recon_need_resid;
  pix_t [7:0]  recon_data;
  logic        resid_upper;
  logic        resid_done;

  assign recon_need_pred  = i_kind != KIND_PCM;
  assign recon_need_resid = !i_zero;
  assign recon_fire       = recon_active_r && (!recon_need_pred || pred_avail) && (!recon_need_resid || i_resid_valid);
  assign pred_take        = recon_fire && recon_need_pred;
  assign recon_last       = recon_fire && recon_beat_r == tu_beats - 1'b1;
  assign pred_queue_pop        = (pred_take && pred_queue_valid) || (i_flush && pred_queue_valid);

  // a residual beat of a 4x4 block holds two rows, the odd one in its high half
  assign resid_upper = i_log2 == 3'd2 && recon_row_r[0];
  assign resid_done  = i_log2 != 3'd2 || recon_row_r[0];

  always_comb begin
    int sum;
    int max_value;
    max_value = (1 << int'(i_bit_depth)) - 1;
    for (int i = 0; i < 8; i++) begin
      sum = 0;
      if (recon_need_pred) begin
        sum = int'(pred_beat[i]);
      end
      if (recon_need_resid) begin
        sum = sum + int'(signed'(i_resid[16*(resid_upper ? (i + 4) % 8 : i) +: 16]));
      end
      if (sum < 0) begin
        recon_data[i] = '0;
      end else if (sum > max_value) begin
        recon_data[i] = pix_t'(max_value);
      end else begin
        recon_data[i] = pix_t'(sum);
      end
    end
  end

  // prediction issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_active_r <= 1'b0;
      issue_row_r    <= '0;
      issue_seg_r    <= '0;
      credit_r       <= CREDIT_W'(PREDQ_DEPTH);
      inter_read_r   <= 1'b0;
    end else begin
      if (i_start_issue) begin
        issue_active_r <= 1'b1;
        issue_row_r    <= '0;
        issue_seg_r    <= '0;
      end else if (issue) begin
        if (issue_last) begin
          issue_active_r <= 1'b0;
        end
        if (issue_seg_r == tu_seg_max) begin
          issue_seg_r <= '0;
          issue_row_r <= issue_row_r + 1'b1;
        end else begin
          issue_seg_r <= issue_seg_r + 1'b1;
        end
      end
      if (i_flush) begin
        issue_active_r <= 1'b0;
      end
      credit_r     <= credit_r - CREDIT_W'(issue) + CREDIT_W'(pred_take || (i_flush && pred_queue_valid));
      inter_read_r <= issue && i_kind == KIND_INTER;
    end
  end

  // reconstruction counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recon_active_r <= 1'b0;
      recon_beat_r   <= '0;
      recon_row_r    <= '0;
      recon_seg_r    <= '0;
    end else begin
      if (i_start_recon) begin
        recon_active_r <= 1'b1;
        recon_beat_r   <= '0;
        recon_row_r    <= '0;
        recon_seg_r    <= '0;
      end else if (recon_fire) begin
        recon_beat_r <= recon_beat_r + 1'b1;
        if (recon_last) begin
          recon_active_r <= 1'b0;
        end
        if (recon_seg_r == tu_seg_max) begin
          recon_seg_r <= '0;
          recon_row_r <= recon_row_r + 1'b1;
        end else begin
          recon_seg_r <= recon_seg_r + 1'b1;
        end
      end
      if (i_flush) begin
        recon_active_r <= 1'b0;
      end
    end
  end

  assign o_resid_pop   = recon_fire && recon_need_resid && resid_done;
  assign o_rd_en       = issue && i_kind == KIND_INTER;
  assign o_rd_x        = i_px + {1'b0, issue_seg_r, 3'b000};
  assign o_rd_y        = i_py + 6'(issue_row_r);
  assign o_wr_en       = recon_fire;
  assign o_wr_x        = i_px + {1'b0, recon_seg_r, 3'b000};
  assign o_wr_y        = i_py + 6'(recon_row_r);
  assign o_wr_data     = recon_data;
  assign o_last        = recon_last;
  assign o_wants_resid = recon_active_r && recon_need_resid;
  assign o_idle        = !issue_active_r && credit_r == CREDIT_W'(PREDQ_DEPTH) && !pred_queue_valid;

`ifndef SYNTHESIS
  property p_predq_room;
    @(posedge i_clk) disable iff (!i_rst_n) pred_queue_push |-> pred_queue_ready;
  endproperty
  assert property (p_predq_room);

  property p_one_push_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(pred_out_valid && inter_read_r);
  endproperty
  assert property (p_one_push_source);

  property p_predq_count;
    @(posedge i_clk) disable iff (!i_rst_n) int'(pred_queue_count) <= PREDQ_DEPTH;
  endproperty
  assert property (p_predq_count);
`endif

endmodule
