module nv_intra_tu
  import nv_pkg::*;
  import nv_intra_pkg::*;
#(
  parameter int unsigned SW = 10
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // a block taken from the dispatch slot: its beats are issued from this cycle on, its reconstruction
  // follows the blocks before it
  input  logic                 i_start,
  input  recon_block_t         i_block,
  input  logic                 i_start_issue,
  input  logic [5:0]           i_mode,
  input  logic                 i_ref,
  input  logic                 i_flush,
  // references of both builders
  input  logic [1:0][64:0][SW-1:0] i_top,
  input  logic [1:0][64:0][SW-1:0] i_left,
  input  logic [1:0][31:0][SW-1:0] i_neg,
  input  logic [1:0][SW-1:0]   i_dc,
  output logic [1:0]           o_ref_busy,
  // residual records
  input  logic                 i_resid_tu_valid,
  input  resid_tu_t            i_resid_tu,
  input  logic                 i_resid_valid,
  input  logic [8*RESID_W-1:0] i_resid,
  output logic                 o_resid_pop,
  // inter prediction read from the CTB buffer, answered in the next cycle
  output logic                 o_rd_en,
  output comp_e                o_rd_plane,
  output logic [3:0]           o_rd_len,
  output logic [5:0]           o_rd_x,
  output logic [5:0]           o_rd_y,
  input  logic [7:0][SW-1:0]   i_rd_data,
  // reconstructed rows into the CTB buffer
  output logic                 o_wr_en,
  output comp_e                o_wr_plane,
  output logic [5:0]           o_wr_x,
  output logic [5:0]           o_wr_y,
  output logic [3:0]           o_wr_len,
  output logic [7:0][SW-1:0]   o_wr_data,
  // the block in reconstruction writes its last beat
  output logic                 o_last,
  output tu_kind_e             o_last_kind,
  output comp_e                o_last_plane,
  output logic [5:0]           o_last_px,
  output logic [5:0]           o_last_py,
  output logic [2:0]           o_last_log2,
  // whether a block not yet written after this cycle is inter
  output logic                 o_hold_inter,
  // the same blocks one by one, oldest first
  output logic [1:0]           o_held,
  output recon_block_t [1:0]   o_held_block,
  output logic                 o_ready,
  output logic                 o_wants_resid,
  output logic                 o_idle
);

  localparam int unsigned BLOCKQ_DEPTH = 2;

  localparam int unsigned PREDQ_DEPTH = 8;
  localparam int unsigned CREDIT_W    = $clog2(PREDQ_DEPTH + 1);

  typedef logic [SW-1:0] pix_t;

  // issue context: the block whose beats are issued, taken straight from the start in its first cycle
  logic        issue_active_r;
  tu_kind_e    issue_kind_r;
  comp_e       issue_plane_r;
  logic [5:0]  issue_px_r;
  logic [5:0]  issue_py_r;
  logic [2:0]  issue_log2_r;
  logic [5:0]  issue_mode_r;
  logic [3:0]  issue_depth_r;
  logic        issue_ref_r;
  tu_kind_e    issue_kind;
  comp_e       issue_plane;
  logic [5:0]  issue_px;
  logic [5:0]  issue_py;
  logic [2:0]  issue_log2;
  logic [5:0]  issue_mode;
  logic [3:0]  issue_depth;
  logic        issue_ref;
  logic [4:0]  issue_row;
  logic [1:0]  issue_seg;
  logic [1:0]  issue_seg_max;
  logic        start_now;

  // a block promoted while the one before it issues its last beat starts in the next cycle
  assign start_now = i_start_issue && !issue_active_r;

  always_comb begin
    if (start_now) begin
      issue_kind  = i_block.kind;
      issue_plane = i_block.plane;
      issue_px    = i_block.px;
      issue_py    = i_block.py;
      issue_log2  = i_block.log2;
      issue_mode  = i_mode;
      issue_depth = i_block.depth;
      issue_ref   = i_ref;
    end else begin
      issue_kind  = issue_kind_r;
      issue_plane = issue_plane_r;
      issue_px    = issue_px_r;
      issue_py    = issue_py_r;
      issue_log2  = issue_log2_r;
      issue_mode  = issue_mode_r;
      issue_depth = issue_depth_r;
      issue_ref   = issue_ref_r;
    end
  end

  assign issue_seg_max = issue_log2 <= 3'd3 ? 2'd0 : 2'((1 << (issue_log2 - 3)) - 1);

  // prediction beats: intra predictor or a read of the inter prediction

  logic [4:0]  issue_row_r;
  logic [1:0]  issue_seg_r;
  logic        issue;
  logic        issue_last;
  logic        issue_ends;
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

  assign issue_row  = start_now ? '0 : issue_row_r;
  assign issue_seg  = start_now ? '0 : issue_seg_r;
  assign issue      = (issue_active_r || start_now) && credit_r != '0;
  assign issue_last = issue && issue_row == 5'((1 << issue_log2) - 1) && issue_seg == issue_seg_max;
  // the same for a block whose issue started before this cycle
  assign issue_ends = issue_active_r && credit_r != '0 && issue_row_r == 5'((1 << issue_log2_r) - 1)
                      && issue_seg_r == (issue_log2_r <= 3'd3 ? 2'd0 : 2'((1 << (issue_log2_r - 3)) - 1));

  nv_intra_pred #(
    .SW(SW)
  ) u_pred (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_issue(issue && issue_kind == KIND_INTRA),
    .i_row(issue_row),
    .i_segment(issue_seg),
    .i_plane(issue_plane),
    .i_log2(issue_log2),
    .i_mode(issue_mode),
    .i_bit_depth(issue_depth),
    .i_ref(issue_ref),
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

  // blocks waiting for reconstruction, the head one in it
  logic        block_push;
  recon_block_t      block_in;
  logic        block_valid;
  logic        block_pop;
  recon_block_t      block;
  logic        block_ready;
  logic [$clog2(BLOCKQ_DEPTH+1)-1:0] block_count;
  recon_block_t second_r;

  assign block_push = i_start;
  assign block_in   = i_block;

  nv_fifo #(
    .WIDTH($bits(recon_block_t)),
    .DEPTH(BLOCKQ_DEPTH)
  ) u_block_queue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n && !i_flush),
    .i_push_valid(block_push),
    .o_push_ready(block_ready),
    .i_push_data(block_in),
    .o_pop_valid(block_valid),
    .i_pop_ready(block_pop),
    .o_pop_data(block),
    .o_count(block_count)
  );

  // the entry behind the head
  always_ff @(posedge i_clk) begin
    if (block_push) begin
      second_r <= block_in;
    end
  end

  // reconstruction: the block's RESID_TU, then prediction plus residual, or PCM samples, into the CTB buffer

  logic        recon_rows_r;
  logic [7:0]  recon_beat_r;
  logic [4:0]  recon_row_r;
  logic [1:0]  recon_seg_r;
  logic [7:0]  recon_beats;
  logic [1:0]  recon_seg_max;
  logic        tu_take;
  logic        tu_take_next;
  logic        second_work;
  logic        recon_fire;
  logic        recon_last;
  logic        recon_need_pred;
  logic        recon_need_resid;
  logic        recon_resid_now;
  logic        recon_work;
  pix_t [7:0]  recon_data;
  logic [4*RESID_W-1:0] resid_high_r;
  logic [8*RESID_W-1:0] resid_row;

  assign recon_beats      = block.log2 == 3'd2 ? 8'd4 : 8'(1 << (2 * block.log2 - 3));
  assign recon_seg_max    = block.log2 <= 3'd3 ? 2'd0 : 2'((1 << (block.log2 - 3)) - 1);
  assign recon_need_pred  = block.kind != KIND_PCM;
  assign recon_need_resid = !block.zero;
  // a residual beat of a 4x4 block holds two rows: it is taken on the even row and its high half kept for
  // the odd one, so that the last row leaves the resid stream free for the next RESID_TU
  assign recon_resid_now  = recon_need_resid && (block.log2 != 3'd2 || !recon_row_r[0]);
  // an inter block without a residual has its prediction in the buffer already
  assign recon_work       = block.kind != KIND_INTER || !block.zero;
  assign second_work      = second_r.kind != KIND_INTER || !second_r.zero;
  assign tu_take          = block_valid && !recon_rows_r && i_resid_tu_valid;
  assign recon_fire       = block_valid && recon_rows_r && (!recon_need_pred || pred_avail)
                            && (!recon_resid_now || i_resid_valid);
  assign pred_take        = recon_fire && recon_need_pred;
  assign recon_last       = recon_fire && recon_beat_r == recon_beats - 1'b1;
  // the next block's RESID_TU in the cycle of the last row
  assign tu_take_next     = recon_last && !recon_resid_now && block_count == 2'd2 && second_work
                            && i_resid_tu_valid;
  assign block_pop        = recon_last || (tu_take && !recon_work);
  assign pred_queue_pop   = (pred_take && pred_queue_valid) || (i_flush && pred_queue_valid);

  assign resid_row = block.log2 == 3'd2 && recon_row_r[0] ? {{4*RESID_W{1'b0}}, resid_high_r} : i_resid;

  always_comb begin
    int sum;
    int max_value;
    max_value = (1 << int'(block.depth)) - 1;
    for (int i = 0; i < 8; i++) begin
      sum = 0;
      if (recon_need_pred) begin
        sum = int'(pred_beat[i]);
      end
      if (recon_need_resid) begin
        sum = sum + int'(signed'(resid_row[16*i +: 16]));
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

  always_ff @(posedge i_clk) begin
    if (recon_fire && recon_resid_now) begin
      resid_high_r <= i_resid[8*RESID_W-1:4*RESID_W];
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
      if (issue) begin
        if (issue_last) begin
          issue_active_r <= 1'b0;
        end
        if (issue_seg == issue_seg_max) begin
          issue_seg_r <= '0;
          issue_row_r <= issue_row + 1'b1;
        end else begin
          issue_seg_r <= issue_seg + 1'b1;
          issue_row_r <= issue_row;
        end
      end
      if (i_start_issue) begin
        issue_active_r <= 1'b1;
        if (!(start_now && issue)) begin
          issue_row_r <= '0;
          issue_seg_r <= '0;
        end
      end
      if (i_flush) begin
        issue_active_r <= 1'b0;
      end
      credit_r     <= credit_r - CREDIT_W'(issue) + CREDIT_W'(pred_take || (i_flush && pred_queue_valid));
      inter_read_r <= issue && issue_kind == KIND_INTER;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_issue) begin
      issue_kind_r  <= i_block.kind;
      issue_plane_r <= i_block.plane;
      issue_px_r    <= i_block.px;
      issue_py_r    <= i_block.py;
      issue_log2_r  <= i_block.log2;
      issue_mode_r  <= i_mode;
      issue_depth_r <= i_block.depth;
      issue_ref_r   <= i_ref;
    end
  end

  // reconstruction counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recon_rows_r <= 1'b0;
      recon_beat_r <= '0;
      recon_row_r  <= '0;
      recon_seg_r  <= '0;
    end else begin
      if ((tu_take && recon_work) || tu_take_next) begin
        recon_rows_r <= 1'b1;
        recon_beat_r <= '0;
        recon_row_r  <= '0;
        recon_seg_r  <= '0;
      end else if (recon_fire) begin
        recon_beat_r <= recon_beat_r + 1'b1;
        if (recon_last) begin
          recon_rows_r <= 1'b0;
        end
        if (recon_seg_r == recon_seg_max) begin
          recon_seg_r <= '0;
          recon_row_r <= recon_row_r + 1'b1;
        end else begin
          recon_seg_r <= recon_seg_r + 1'b1;
        end
      end
      if (i_flush) begin
        recon_rows_r <= 1'b0;
      end
    end
  end

  // blocks still to be written after this cycle; the head one is released as its last beat is written
  always_comb begin
    o_held          = '0;
    o_held_block[0] = block;
    o_held_block[1] = second_r;
    o_held[0]       = block_valid && !block_pop && recon_work;
    o_held[1]       = block_count == 2'd2 && second_work;
    if (block_pop) begin
      o_held[0]       = block_count == 2'd2 && second_work;
      o_held_block[0] = second_r;
      o_held[1]       = 1'b0;
    end
    o_hold_inter = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (o_held[k]) begin
        o_hold_inter = o_hold_inter || o_held_block[k].kind == KIND_INTER;
      end
    end
  end

  // builders that a later beat still needs; a builder started now overwrites no reference before the
  // third cycle, by which time the last beat of this cycle has been gathered
  always_comb begin
    o_ref_busy = '0;
    if (issue_active_r && !issue_ends && issue_kind_r == KIND_INTRA) begin
      o_ref_busy[issue_ref_r] = 1'b1;
    end
  end

  assign o_resid_pop   = tu_take || tu_take_next || (recon_fire && recon_resid_now);
  assign o_rd_en       = issue && issue_kind == KIND_INTER;
  assign o_rd_plane    = issue_plane;
  assign o_rd_len      = issue_log2 == 3'd2 ? 4'd4 : 4'd8;
  assign o_rd_x        = issue_px + {1'b0, issue_seg, 3'b000};
  assign o_rd_y        = issue_py + 6'(issue_row);
  assign o_wr_en       = recon_fire;
  assign o_wr_plane    = block.plane;
  assign o_wr_x        = block.px + {1'b0, recon_seg_r, 3'b000};
  assign o_wr_y        = block.py + 6'(recon_row_r);
  assign o_wr_len      = block.log2 == 3'd2 ? 4'd4 : 4'd8;
  assign o_wr_data     = recon_data;
  assign o_last        = recon_last;
  assign o_last_kind   = block.kind;
  assign o_last_plane  = block.plane;
  assign o_last_px     = block.px;
  assign o_last_py     = block.py;
  assign o_last_log2   = block.log2;
  // the next block may start in the cycle of this one's last issue
  assign o_ready       = (!issue_active_r || issue_ends) && block_ready;
  assign o_wants_resid = block_valid && recon_rows_r && recon_resid_now;
  assign o_idle        = !issue_active_r && credit_r == CREDIT_W'(PREDQ_DEPTH) && !pred_queue_valid && !block_valid;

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

  property p_block_room;
    @(posedge i_clk) disable iff (!i_rst_n) block_push |-> block_ready;
  endproperty
  assert property (p_block_room);

  property p_issue_when_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_start_issue |-> !issue_active_r || issue_ends;
  endproperty
  assert property (p_issue_when_free);

  // a transform block pairs with the residual record of the same block
  property p_tu_pairs;
    @(posedge i_clk) disable iff (!i_rst_n)
      tu_take
        |-> (i_resid_tu.comp == block.plane && i_resid_tu.log2_size == block.log2
             && (block.plane == COMP_Y ? i_resid_tu.x : i_resid_tu.x >> 1) == block.px
             && (block.plane == COMP_Y ? i_resid_tu.y : i_resid_tu.y >> 1) == block.py
             && i_resid_tu.pcm == (block.kind == KIND_PCM)
             && (i_resid_tu.pcm || i_resid_tu.zero == block.zero));
  endproperty
  assert property (p_tu_pairs);

  property p_tu_pairs_next;
    @(posedge i_clk) disable iff (!i_rst_n)
      tu_take_next
        |-> (i_resid_tu.comp == second_r.plane && i_resid_tu.log2_size == second_r.log2
             && (second_r.plane == COMP_Y ? i_resid_tu.x : i_resid_tu.x >> 1) == second_r.px
             && (second_r.plane == COMP_Y ? i_resid_tu.y : i_resid_tu.y >> 1) == second_r.py
             && i_resid_tu.pcm == (second_r.kind == KIND_PCM)
             && (i_resid_tu.pcm || i_resid_tu.zero == second_r.zero));
  endproperty
  assert property (p_tu_pairs_next);
`endif

endmodule
