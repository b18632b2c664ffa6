module nv_inter #(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_mv_valid,
  output logic o_mv_ready,
  input  nv_pkg::mv_rec_t i_mv,
  output logic o_ref_rd_req_valid,
  input  logic i_ref_rd_req_ready,
  output nv_axi_pkg::mem_rd_req_t o_ref_rd_req,
  input  logic i_ref_rd_data_valid,
  input  nv_axi_pkg::mem_rd_data_t i_ref_rd_data,
  input  nv_pkg::watermark_t i_wm,
  output logic o_ipred_valid,
  input  logic i_ipred_ready,
  output nv_pkg::ipred_rec_t o_ipred,
  output nv_pkg::pic_release_t o_release,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  import nv_pkg::*;
  import nv_inter_pkg::*;

  localparam int unsigned IN_DEPTH   = 4;

  typedef enum logic [2:0] {
    I_IDLE,
    I_RELEASE,
    I_WEIGHTS,
    I_PU_HEAD,
    I_BLOCKS
  } inter_state_e;

  inter_state_e state_r;
  inter_state_e state_nxt;

  // input FIFO
  logic    head_valid;
  logic    head_pop;
  mv_rec_t head;
  logic [$clog2(IN_DEPTH+1)-1:0] in_count;

  nv_fifo #(
    .WIDTH($bits(mv_rec_t)),
    .DEPTH(IN_DEPTH)
  ) u_in (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_mv_valid),
    .o_push_ready(o_mv_ready),
    .i_push_data(i_mv),
    .o_pop_valid(head_valid),
    .i_pop_ready(head_pop),
    .o_pop_data(head),
    .o_count(in_count)
  );

  param_beat_t head_beat;
  ctu_info_t   head_info;
  mv_pu_t      head_pu;

  assign head_beat = param_beat_t'(head.payload[BEAT_W-1:0]);
  assign head_info = ctu_info_t'(head.payload[CTU_INFO_W-1:0]);
  assign head_pu   = mv_pu_t'(head.payload[$bits(mv_pu_t)-1:0]);

  // output register slice
  logic       out_push;
  logic       out_ready;
  ipred_rec_t out_data;

  nv_skid #(.WIDTH($bits(ipred_rec_t))) u_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(out_push),
    .o_ready(out_ready),
    .i_data(out_data),
    .o_valid(o_ipred_valid),
    .i_ready(i_ipred_ready),
    .o_data(o_ipred)
  );

  // the whole parameter records are kept; this unit reads some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t            pic;
  slice_param_t          slice;
  ctu_info_t             ctu_r;
  mv_pu_t                pu_r;
  ref_pic_t              ref_l0;
  ref_pic_t              ref_l1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  explicit_r;

  assign ref_l0 = pic.refs[pu_r.ref_l0.slot];
  assign ref_l1 = pic.refs[pu_r.ref_l1.slot];

  // parameter shadows
  logic pic_wr;
  logic slice_wr;

  assign pic_wr   = state_r == I_IDLE && head_valid && head.kind == K_PIC;
  assign slice_wr = state_r == I_IDLE && head_valid && head.kind == K_SLICE;

  nv_param_shadow #(
    .RECORD_W($bits(pic_param_t))
  ) u_pic (
    .i_clk(i_clk),
    .i_wr(pic_wr),
    .i_index(head_beat.index),
    .i_word(head_beat.word),
    .o_record(pic)
  );

  nv_param_shadow #(
    .RECORD_W($bits(slice_param_t))
  ) u_slice (
    .i_clk(i_clk),
    .i_wr(slice_wr),
    .i_index(head_beat.index),
    .i_word(head_beat.word),
    .o_record(slice)
  );

  // explicit weights, index 16 * list + ref_idx
  logic       weight_wr;
  logic [4:0] weight_rd_addr;
  weight_t    weight_q;
  weight_t    weight_l0_r;
  weight_t    weight_l1_r;

  assign weight_wr = state_r == I_IDLE && head_valid && head.kind == K_AUX && head_beat.aux == AUX_WEIGHT;

  nv_ram_1r1w #(
    .WIDTH($bits(weight_t)),
    .DEPTH(32)
  ) u_weights (
    .i_clk(i_clk),
    .i_rd_en(!weight_wr),
    .i_rd_addr(weight_rd_addr),
    .o_rd_data(weight_q),
    .i_wr_en(weight_wr),
    .i_wr_addr(head_beat.index[4:0]),
    .i_wr_data(weight_t'(head_beat.word[$bits(weight_t)-1:0]))
  );

  // released picture numbers wait here until the lookup takes the release record
  logic                   release_held_r;
  logic [DPB_SIZE-1:0]    release_valid_r;
  pic_id_t [DPB_SIZE-1:0] release_id_r;

  // PU buffer rows are taken in PU order and given back by the read-out in the same order
  logic [4:0]           pu_seq_r;
  logic [4:0]           pu_freed_r;
  logic [PU_ROW_W-1:0]  pu_row_r;
  logic [PU_ROW_W-1:0]  pu_row_freed_r;
  logic                 pu_free;
  logic [6:0]           pu_free_rows;
  logic [PU_SLOT_W-1:0] pu_free_slot;

  // blocks of the PU, 32x16 luma at most
  logic       block_push;
  logic       block_ready;
  logic       block_valid;
  logic       block_pop;
  block_t     block_nxt;
  block_t     block_head;
  logic [5:0] bx_r;
  logic [5:0] by_r;
  logic       last_col;
  logic       last_row;

  assign last_col = 7'(bx_r) + 7'(BLOCK_W) >= pu_r.w;
  assign last_row = 7'(by_r) + 7'(BLOCK_H) >= pu_r.h;

  always_comb begin
    logic [X_W-1:0] pu_x;
    logic [Y_W-1:0] pu_y;
    pu_x = (X_W'(ctu_r.ctb_x) << pic.log2_ctb) + X_W'(pu_r.x);
    pu_y = (Y_W'(ctu_r.ctb_y) << pic.log2_ctb) + Y_W'(pu_r.y);
    block_nxt                  = '0;
    block_nxt.pu_seq           = pu_seq_r;
    block_nxt.pu_base          = pu_row_r[6:2];
    block_nxt.pu_end           = pu_row_r + PU_ROW_W'(pu_r.h);
    block_nxt.last_of_pu       = last_col && last_row;
    block_nxt.x                = bx_r;
    block_nxt.y                = by_r;
    block_nxt.w                = last_col ? 6'(pu_r.w - 7'(bx_r)) : 6'(BLOCK_W);
    block_nxt.h                = last_row ? 5'(pu_r.h - 7'(by_r)) : 5'(BLOCK_H);
    block_nxt.abs_x            = pu_x + X_W'(bx_r);
    block_nxt.abs_y            = pu_y + Y_W'(by_r);
    block_nxt.width            = pic.width;
    block_nxt.height           = pic.height;
    block_nxt.p010             = pic.p010;
    block_nxt.bit_depth_luma   = pic.bit_depth_luma;
    block_nxt.bit_depth_chroma = pic.bit_depth_chroma;
    block_nxt.weighted         = explicit_r;
    block_nxt.luma_denom       = slice.luma_log2_weight_denom;
    block_nxt.chroma_denom     = slice.chroma_log2_weight_denom;
    block_nxt.weight_l0        = weight_l0_r;
    block_nxt.weight_l1        = weight_l1_r;
    block_nxt.l0               = '{used: pu_r.pred_l0, grey: pu_r.ref_l0.grey, pic_id: ref_l0.pic_id,
                                   luma_base: ref_l0.ref_luma_base, chroma_base: ref_l0.ref_chroma_base,
                                   pitch: ref_l0.pitch, in_flight: ref_l0.in_flight, ref_job: ref_l0.job,
                                   mv: pu_r.mv_l0};
    block_nxt.l1               = '{used: pu_r.pred_l1, grey: pu_r.ref_l1.grey, pic_id: ref_l1.pic_id,
                                   luma_base: ref_l1.ref_luma_base, chroma_base: ref_l1.ref_chroma_base,
                                   pitch: ref_l1.pitch, in_flight: ref_l1.in_flight, ref_job: ref_l1.job,
                                   mv: pu_r.mv_l1};
    block_nxt.job              = pic.job;
    block_nxt.slice_addr       = ctu_r.slice_addr_rs;
    block_nxt.ctb_addr         = ctu_r.addr_rs;
    if (state_r == I_RELEASE) begin
      block_nxt.release_rec = 1'b1;
    end
  end

  nv_fifo #(
    .WIDTH($bits(block_t)),
    .DEPTH(2)
  ) u_blocks (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(block_push),
    .o_push_ready(block_ready),
    .i_push_data(block_nxt),
    .o_pop_valid(block_valid),
    .i_pop_ready(block_pop),
    .o_pop_data(block_head),
    .o_count()
  );

  // records for the read-out
  logic     out_q_push;
  logic     out_q_ready;
  logic     out_q_valid;
  logic     out_q_pop;
  out_job_t out_q_data;
  out_job_t out_head;

  nv_fifo #(
    .WIDTH($bits(out_job_t)),
    .DEPTH(16)
  ) u_out_q (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(out_q_push),
    .o_push_ready(out_q_ready),
    .i_push_data(out_q_data),
    .o_pop_valid(out_q_valid),
    .i_pop_ready(out_q_pop),
    .o_pop_data(out_head),
    .o_count()
  );

  // sequencer
  ipred_pu_t pu_head;

  always_comb begin
    pu_head            = '0;
    pu_head.x          = pu_r.x;
    pu_head.y          = pu_r.y;
    pu_head.w          = pu_r.w;
    pu_head.h          = pu_r.h;
    pu_head.last_in_cu = pu_r.last_in_cu;
  end

  logic pic_last_beat;

  assign pic_last_beat = head.kind == K_PIC && 32'(head_beat.index) == PIC_PARAM_BEATS - 1;

  always_comb begin
    state_nxt      = state_r;
    head_pop       = 1'b0;
    out_q_push     = 1'b0;
    out_q_data     = '0;
    block_push     = 1'b0;
    weight_rd_addr = {1'b0, head_pu.ref_idx_l0};

    case (state_r)
      I_IDLE: begin
        if (head_valid) begin
          case (head.kind)
            K_PIC: begin
              // the last beat of a picture record waits until the previous releases are taken
              if (!pic_last_beat || !release_held_r) begin
                head_pop = 1'b1;
                if (pic_last_beat) begin
                  state_nxt = I_RELEASE;
                end
              end
            end
            K_SLICE, K_AUX: begin
              head_pop = 1'b1;
            end
            K_DATA: begin
              head_pop  = 1'b1;
              state_nxt = I_WEIGHTS;
            end
            default: begin
              if (out_q_ready) begin
                head_pop       = 1'b1;
                out_q_push     = 1'b1;
                out_q_data.rec = '{kind: head.kind, beat_kind: IPRED_PU,
                                   payload: head.kind == K_CTU ? SAMPLE_PAYLOAD_W'(head_info) : '0};
              end
            end
          endcase
        end
      end

      I_RELEASE: begin
        if (pic.release_valid == '0) begin
          state_nxt = I_IDLE;
        end else if (block_ready) begin
          block_push = 1'b1;
          state_nxt  = I_IDLE;
        end
      end

      I_WEIGHTS: begin
        weight_rd_addr = {1'b1, pu_r.ref_idx_l1};
        state_nxt      = I_PU_HEAD;
      end

      I_PU_HEAD: begin
        weight_rd_addr = {1'b1, pu_r.ref_idx_l1};
        if (out_q_ready) begin
          out_q_push       = 1'b1;
          out_q_data.is_pu = 1'b1;
          out_q_data.pu_slot = pu_seq_r[PU_SLOT_W-1:0];
          out_q_data.pu_base = pu_row_r[6:2];
          out_q_data.rec   = '{kind: K_DATA, beat_kind: IPRED_PU, payload: SAMPLE_PAYLOAD_W'(pu_head)};
          state_nxt        = I_BLOCKS;
        end
      end

      I_BLOCKS: begin
        if (block_ready) begin
          block_push = 1'b1;
          if (last_col && last_row) begin
            state_nxt = I_IDLE;
          end
        end
      end

      default: state_nxt = I_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= I_IDLE;
      release_held_r <= 1'b0;
      pu_seq_r       <= '0;
      pu_freed_r     <= '0;
      pu_row_r       <= '0;
      pu_row_freed_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == I_RELEASE && block_push) begin
        release_held_r <= 1'b1;
      end else if (block_pop && block_head.release_rec) begin
        release_held_r <= 1'b0;
      end
      if (pu_free) begin
        pu_freed_r     <= pu_freed_r + 1'b1;
        pu_row_freed_r <= pu_row_freed_r + PU_ROW_W'(pu_free_rows);
      end
      if (state_r == I_BLOCKS && block_push && last_col && last_row) begin
        pu_seq_r <= pu_seq_r + 1'b1;
        pu_row_r <= pu_row_r + PU_ROW_W'(pu_r.h);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == I_IDLE && head_valid) begin
      if (head.kind == K_CTU) begin
        ctu_r <= head_info;
      end
      if (head.kind == K_DATA) begin
        pu_r <= head_pu;
      end
    end
    if (state_r == I_RELEASE && block_push) begin
      release_valid_r <= pic.release_valid;
      release_id_r    <= pic.release_id;
    end
    if (state_r == I_WEIGHTS) begin
      weight_l0_r <= weight_q;
      // a concealed CTU is a plain copy, and a picture concealed whole has no slice of its own to weight it
      explicit_r  <= !ctu_r.concealed && slice.weights_present &&
                     ((slice.slice_type == SLICE_P && pic.weighted_pred) ||
                      (slice.slice_type == SLICE_B && pic.weighted_bipred));
    end
    if (state_r == I_PU_HEAD) begin
      weight_l1_r <= weight_q;
      bx_r        <= '0;
      by_r        <= '0;
    end
    if (state_r == I_BLOCKS && block_push) begin
      if (last_col) begin
        bx_r <= '0;
        by_r <= by_r + 6'(BLOCK_H);
      end else begin
        bx_r <= bx_r + 6'(BLOCK_W);
      end
    end
  end

  // reference cache
  logic [1:0][BLOCK_SLOTS-1:0] slot_ready;
  block_t                      slot_block [BLOCK_SLOTS];
  footprint_t                  slot_fp [BLOCK_SLOTS][2][2];
  line_map_t                   slot_map [BLOCK_SLOTS][2][2];
  logic [1:0]                  unlock_valid;
  logic [1:0][PLANE_LINES-1:0] unlock_lines;
  logic [1:0]                  unlock_end;
  logic [SLOT_IDX_W-1:0]       unlock_slot [2];
  logic [1:0]                  unlock_list;
  logic [1:0]                  unlock_last;
  logic [LINES-1:0]            line_ready;
  logic [1:0]                  rd_en_even;
  logic [1:0]                  rd_en_odd;
  logic [1:0][BANK_ADDR_W-1:0] rd_addr_even;
  logic [1:0][BANK_ADDR_W-1:0] rd_addr_odd;
  logic [1:0][255:0]           rd_even;
  logic [1:0][255:0]           rd_odd;
  logic                        cache_idle;

  nv_inter_cache u_cache (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_block_valid(block_valid),
    .o_block_ready(block_pop),
    .i_block(block_head),
    .i_release_valid(release_valid_r),
    .i_release_id(release_id_r),
    .o_slot_ready(slot_ready),
    .o_slot_block(slot_block),
    .o_slot_fp(slot_fp),
    .o_slot_map(slot_map),
    .i_unlock_valid(unlock_valid),
    .i_unlock_lines(unlock_lines),
    .i_unlock_end(unlock_end),
    .i_unlock_slot(unlock_slot),
    .i_unlock_list(unlock_list),
    .i_unlock_last(unlock_last),
    .o_line_ready(line_ready),
    .i_rd_en_even(rd_en_even),
    .i_rd_en_odd(rd_en_odd),
    .i_rd_addr_even(rd_addr_even),
    .i_rd_addr_odd(rd_addr_odd),
    .o_rd_even(rd_even),
    .o_rd_odd(rd_odd),
    .o_req_valid(o_ref_rd_req_valid),
    .i_req_ready(i_ref_rd_req_ready),
    .o_req(o_ref_rd_req),
    .i_data_valid(i_ref_rd_data_valid),
    .i_data(i_ref_rd_data),
    .i_wm(i_wm),
    .o_release(o_release),
    .o_err_valid(o_err_valid),
    .o_err(o_err),
    .o_idle(cache_idle)
  );

  // luma and chroma paths: each filters the blocks in order, list 0 then list 1
  logic [PU_WINDOW-1:0]            luma_done_r;
  logic [PU_WINDOW-1:0]            chroma_done_r;
  logic [1:0]                      plane_done;
  logic [1:0][PU_SLOT_W-1:0]       plane_slot;
  logic [1:0][LANES*SAMPLE_W-1:0]  final_q;
  logic                            luma_rd_en;
  logic [$clog2(FINAL_LUMA_DEPTH)-1:0]   luma_rd_addr;
  logic                            chroma_rd_en;
  logic [$clog2(FINAL_CHROMA_DEPTH)-1:0] chroma_rd_addr;
  logic [1:0]                      path_busy;

  for (genvar p = 0; p < 2; p++) begin : g_path
    logic [SLOT_IDX_W-1:0] slot_r;
    logic                  list_r;
    logic [SLOT_IDX_W-1:0] run_slot_r;
    logic                  run_list_r;
    logic                  run_last_r;
    // blocks, lists and footprints carry fields for the lookup and the weighting
    /* verilator lint_off UNUSEDSIGNAL */
    block_t                blk;
    block_list_t           bl;
    footprint_t            fp;
    /* verilator lint_on UNUSEDSIGNAL */
    localparam int unsigned FINAL_W = $clog2(p == 1 ? FINAL_CHROMA_DEPTH : FINAL_LUMA_DEPTH);
    logic                  list;
    logic                  bi;
    logic                  last_list;
    logic                  pu_room;
    logic                  start;
    logic                  filter_busy;
    logic                  reads_done;
    logic                  line_unlock;
    logic                  job_ready;
    filter_job_t           fjob;
    weigh_job_t            wjob;
    logic                  f_valid;
    logic [3:0]            f_row;
    logic [1:0]            f_strip;
    inter_row_t            f_values;
    logic                  f_done;
    logic                  weight_idle;

    assign blk       = slot_block[slot_r];
    assign list      = list_r || !blk.l0.used;
    assign bl        = list ? blk.l1 : blk.l0;
    assign fp        = slot_fp[slot_r][list][p];
    assign bi        = blk.l0.used && blk.l1.used;
    assign last_list = list || !blk.l1.used;
    assign pu_room   = 5'(blk.pu_seq - pu_freed_r) < 5'(PU_WINDOW) && PU_ROW_W'(blk.pu_end - pu_row_freed_r) <= PU_ROW_W'(PU_ROWS);
    assign start     = slot_ready[p][slot_r] && !filter_busy && job_ready && pu_room;

    always_comb begin
      logic [3:0]  bit_depth;
      logic [4:0]  shift;
      logic [4:0]  log2wd;
      fjob          = '0;
      fjob.slot     = slot_r;
      fjob.list     = list;
      fjob.grey     = bl.grey;
      fjob.bytes2   = blk.p010;
      fjob.x0       = fp.x0;
      fjob.y0       = fp.y0;
      fjob.tx0      = fp.tx0;
      fjob.ty0      = fp.ty0;
      fjob.cols     = fp.cols;
      fjob.strips   = 3'((7'(blk.w) + 7'd7) >> 3);
      if (p == 1) begin
        bit_depth     = blk.bit_depth_chroma;
        fjob.plane_w  = blk.width >> 1;
        fjob.plane_h  = blk.height >> 1;
        fjob.rows     = 5'((blk.h >> 1) + 5'd3);
        fjob.width    = blk.w >> 1;
        fjob.frac_x   = bl.mv.x[2:0];
        fjob.frac_y   = bl.mv.y[2:0];
      end else begin
        bit_depth     = blk.bit_depth_luma;
        fjob.plane_w  = blk.width;
        fjob.plane_h  = blk.height;
        fjob.rows     = 5'(blk.h + 5'd7);
        fjob.width    = blk.w;
        fjob.frac_x   = {1'b0, bl.mv.x[1:0]};
        fjob.frac_y   = {1'b0, bl.mv.y[1:0]};
      end
      fjob.bit_depth = bit_depth;

      // 8.5.3.3.4.2 is 8.5.3.3.4.3 with unit weights, zero offsets and a zero denominator
      shift           = 5'(4'd14 - bit_depth);
      log2wd          = shift + (blk.weighted ? 5'(p == 1 ? blk.chroma_denom : blk.luma_denom) : 5'd0);
      wjob            = '0;
      wjob.first      = bi && !list;
      wjob.second     = bi && list;
      wjob.pu_slot    = blk.pu_seq[PU_SLOT_W-1:0];
      wjob.row0       = p == 1 ? 7'(6'(blk.y >> 1) + {blk.pu_base, 1'b0}) : 7'(blk.y) + {blk.pu_base, 2'b0};
      wjob.x          = blk.x;
      wjob.y          = blk.y;
      wjob.plane_done = blk.last_of_pu && last_list;
      wjob.bit_depth  = bit_depth;
      wjob.shift      = wjob.second ? log2wd + 1'b1 : log2wd;
      for (int c = 0; c < 2; c++) begin
        logic signed [9:0]  weight0;
        logic signed [9:0]  weight1;
        logic signed [27:0] offset0;
        logic signed [27:0] offset1;
        if (!blk.weighted) begin
          weight0 = 10'sd1;
          weight1 = 10'sd1;
          offset0 = '0;
          offset1 = '0;
        end else if (p == 0) begin
          weight0 = 10'(blk.weight_l0.luma_weight);
          weight1 = 10'(blk.weight_l1.luma_weight);
          offset0 = 28'(blk.weight_l0.luma_offset) <<< (bit_depth - 4'd8);
          offset1 = 28'(blk.weight_l1.luma_offset) <<< (bit_depth - 4'd8);
        end else if (c == 0) begin
          weight0 = 10'(blk.weight_l0.cb_weight);
          weight1 = 10'(blk.weight_l1.cb_weight);
          offset0 = 28'(blk.weight_l0.cb_offset) <<< (bit_depth - 4'd8);
          offset1 = 28'(blk.weight_l1.cb_offset) <<< (bit_depth - 4'd8);
        end else begin
          weight0 = 10'(blk.weight_l0.cr_weight);
          weight1 = 10'(blk.weight_l1.cr_weight);
          offset0 = 28'(blk.weight_l0.cr_offset) <<< (bit_depth - 4'd8);
          offset1 = 28'(blk.weight_l1.cr_offset) <<< (bit_depth - 4'd8);
        end
        if (wjob.second) begin
          wjob.weight_a[c] = weight0;
          wjob.weight_b[c] = weight1;
          wjob.round[c]    = (offset0 + offset1 + 28'sd1) <<< log2wd;
        end else begin
          wjob.weight_a[c] = list ? weight1 : weight0;
          wjob.weight_b[c] = '0;
          wjob.round[c]    = (28'sd1 <<< (log2wd - 1'b1)) + ((list ? offset1 : offset0) <<< log2wd);
        end
      end
    end

    nv_inter_filter #(
      .CHROMA(p == 1)
    ) u_filter (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .i_job(fjob),
      .i_map(slot_map[slot_r][list][p]),
      .i_line_ready(line_ready[p * PLANE_LINES +: PLANE_LINES]),
      .o_rd_en_even(rd_en_even[p]),
      .o_rd_en_odd(rd_en_odd[p]),
      .o_rd_addr_even(rd_addr_even[p]),
      .o_rd_addr_odd(rd_addr_odd[p]),
      .i_rd_even(rd_even[p]),
      .i_rd_odd(rd_odd[p]),
      .o_reads_done(reads_done),
      .o_unlock_valid(line_unlock),
      .o_unlock_lines(unlock_lines[p]),
      .o_valid(f_valid),
      .o_row(f_row),
      .o_strip(f_strip),
      .o_values(f_values),
      .o_done(f_done),
      .o_busy(filter_busy)
    );

    nv_inter_weight #(
      .CHROMA(p == 1),
      .FIRST_DEPTH(p == 1 ? FIRST_CHROMA_DEPTH : FIRST_LUMA_DEPTH),
      .FINAL_DEPTH(p == 1 ? FINAL_CHROMA_DEPTH : FINAL_LUMA_DEPTH)
    ) u_weight (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job_push(start),
      .o_job_ready(job_ready),
      .i_job(wjob),
      .i_valid(f_valid),
      .i_row(f_row),
      .i_strip(f_strip),
      .i_values(f_values),
      .i_done(f_done),
      .o_plane_done(plane_done[p]),
      .o_plane_slot(plane_slot[p]),
      .i_rd_en(p == 1 ? chroma_rd_en : luma_rd_en),
      .i_rd_addr(p == 1 ? FINAL_W'(chroma_rd_addr) : FINAL_W'(luma_rd_addr)),
      .o_rd_data(final_q[p]),
      .o_idle(weight_idle)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_r <= '0;
        list_r <= 1'b0;
      end else if (start) begin
        if (last_list) begin
          slot_r <= slot_r + 1'b1;
          list_r <= 1'b0;
        end else begin
          list_r <= 1'b1;
        end
      end
    end

    // a job's lines are unlocked as the filter reads their last rows, and the job is over after its last row
    always_ff @(posedge i_clk) begin
      if (start) begin
        run_slot_r <= slot_r;
        run_list_r <= list;
        run_last_r <= last_list;
      end
    end

    assign unlock_valid[p] = reads_done || line_unlock;
    assign unlock_end[p]   = reads_done;
    assign unlock_slot[p]  = run_slot_r;
    assign unlock_list[p]  = run_list_r;
    assign unlock_last[p]  = run_last_r;
    assign path_busy[p]    = filter_busy || !weight_idle;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_done_r   <= '0;
      chroma_done_r <= '0;
    end else begin
      for (int i = 0; i < PU_WINDOW; i++) begin
        if (plane_done[0] && plane_slot[0] == PU_SLOT_W'(i)) begin
          luma_done_r[i] <= 1'b1;
        end else if (pu_free && pu_free_slot == PU_SLOT_W'(i)) begin
          luma_done_r[i] <= 1'b0;
        end
        if (plane_done[1] && plane_slot[1] == PU_SLOT_W'(i)) begin
          chroma_done_r[i] <= 1'b1;
        end else if (pu_free && pu_free_slot == PU_SLOT_W'(i)) begin
          chroma_done_r[i] <= 1'b0;
        end
      end
    end
  end

  nv_inter_out u_out_seq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job_valid(out_q_valid),
    .o_job_pop(out_q_pop),
    .i_job(out_head),
    .i_luma_done(luma_done_r),
    .i_chroma_done(chroma_done_r),
    .o_free(pu_free),
    .o_free_slot(pu_free_slot),
    .o_free_rows(pu_free_rows),
    .o_luma_rd_en(luma_rd_en),
    .o_luma_rd_addr(luma_rd_addr),
    .i_luma_rd_data(final_q[0]),
    .o_chroma_rd_en(chroma_rd_en),
    .o_chroma_rd_addr(chroma_rd_addr),
    .i_chroma_rd_data(final_q[1]),
    .o_push(out_push),
    .i_ready(out_ready),
    .o_data(out_data)
  );

  logic unused_bits;
  assign unused_bits = ^{cache_idle, path_busy};

`ifndef SYNTHESIS
  property p_in_bound;
    @(posedge i_clk) disable iff (!i_rst_n) in_count <= ($clog2(IN_DEPTH+1))'(IN_DEPTH);
  endproperty
  assert property (p_in_bound);

  property p_pu_size;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == I_BLOCKS |-> (pu_r.w <= 7'd64 && pu_r.h <= 7'd64 && pu_r.w != '0);
  endproperty
  assert property (p_pu_size);

  // a plane of a PU is never finished over one the read-out has not yet sent
  property p_done_free;
    @(posedge i_clk) disable iff (!i_rst_n) (plane_done[0] |-> !luma_done_r[plane_slot[0]])
      and (plane_done[1] |-> !chroma_done_r[plane_slot[1]]);
  endproperty
  assert property (p_done_free);

  // 16 PU headers queued and one in the read-out, so the PU numbers never wrap past the read-out
  property p_pu_window;
    @(posedge i_clk) disable iff (!i_rst_n) 5'(pu_seq_r - pu_freed_r) <= 5'd17;
  endproperty
  assert property (p_pu_window);

  // the read-out gives back no more rows than were taken
  property p_pu_rows;
    @(posedge i_clk) disable iff (!i_rst_n) PU_ROW_W'(pu_row_r - pu_row_freed_r) <= PU_ROW_W'(17 * 64);
  endproperty
  assert property (p_pu_rows);
`endif

endmodule
