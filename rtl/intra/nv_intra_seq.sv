module nv_intra_seq
  import nv_pkg::*;
  import nv_intra_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // heads of the three input FIFOs
  input  logic                 i_pred_valid,
  input  rec_kind_e            i_pred_kind,
  input  logic                 i_resid_valid,
  input  rec_kind_e            i_resid_kind,
  input  logic                 i_ipred_valid,
  input  rec_kind_e            i_ipred_kind,
  input  logic                 i_pred_is_cu,
  input  logic                 i_pred_is_tu,
  input  logic                 i_resid_is_row,
  input  logic                 i_ipred_is_pu,
  input  logic                 i_ipred_is_sample,
  input  ctu_info_t            i_head_ctu,
  input  logic [3:0]           i_head_cu_x,
  input  logic [3:0]           i_head_cu_y,
  input  logic [2:0]           i_head_cu_log2,
  input  pred_mode_e           i_head_cu_mode,
  input  logic [PARAM_IDX_W-1:0] i_pic_index,
  input  logic [PARAM_W-1:0]   i_pic_word,
  output logic                 o_pred_pop,
  output logic                 o_resid_pop,
  output logic                 o_ipred_pop,
  // state of the other parts
  input  logic                 i_tu_resid_pop,
  input  logic                 i_tu_idle,
  input  logic                 i_recon_wants_resid,
  input  logic                 i_dispatch_room,
  input  logic                 i_dispatch_empty,
  input  logic                 i_dispatch_busy,
  input  logic [1:0]           i_buf_busy,
  input  logic                 i_corner_done,
  input  logic                 i_copy_done,
  input  logic                 i_out_cmd_ready,
  input  logic                 i_pu_open,
  input  logic                 i_inter_cu_last,
  // controls
  output logic                 o_ctu_start,
  output logic                 o_cu_active,
  output logic                 o_inter_active,
  output logic                 o_inter_done,
  output logic                 o_abort,
  output logic                 o_dispatch_take,
  output logic                 o_cu_take,
  output logic                 o_corner_start,
  output logic                 o_copy_start,
  output logic                 o_out_cmd_push,
  output out_cmd_t             o_out_cmd,
  // picture, CTU and CU context
  output logic [12:0]          o_width,
  output logic [11:0]          o_height,
  output logic [3:0]           o_depth_luma,
  output logic [3:0]           o_depth_chroma,
  output logic                 o_strong,
  output logic                 o_constrained,
  output logic [CTB_X_W-1:0]   o_ctb_x,
  output logic [CTB_Y_W-1:0]   o_ctb_y,
  output logic                 o_avail_left,
  output logic                 o_avail_up,
  output logic                 o_avail_up_left,
  output logic                 o_avail_up_right,
  output logic                 o_cur_buf,
  output logic [6:0]           o_ctb_size,
  output logic [12:0]          o_origin_x,
  output logic [11:0]          o_origin_y,
  output logic [6:0]           o_rows_in_pic,
  output logic [6:0]           o_columns_in_pic,
  output logic [3:0]           o_cu_x,
  output logic [3:0]           o_cu_y,
  output logic [2:0]           o_cu_log2,
  output pred_mode_e           o_cu_mode
);

  typedef enum logic [3:0] {
    M_IDLE     = 4'd0,
    M_CTU_WAIT = 4'd1,
    M_CORNER   = 4'd2,
    M_CU       = 4'd3,
    M_INTER    = 4'd4,
    M_COPY     = 4'd5,
    M_PIC_END  = 4'd6,
    M_ABORT    = 4'd7
  } main_state_e;

  main_state_e state_r;
  main_state_e state_nxt;
  logic        abort_pred_r;
  logic        abort_resid_r;
  logic        abort_ipred_r;

  // picture parameters: the whole record is kept, this unit reads some of its fields

  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t  pic;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        pic_wr;
  logic [12:0] width_r;
  logic [11:0] height_r;
  logic [2:0]  log2_ctb_r;
  logic [3:0]  depth_luma_r;
  logic [3:0]  depth_chroma_r;
  logic        strong_r;
  logic        constrained_r;

  assign pic_wr = i_pred_valid && i_pred_kind == K_PIC && state_r == M_IDLE;

  nv_param_shadow #(
    .RECORD_W($bits(pic_param_t))
  ) u_pic (
    .i_clk(i_clk),
    .i_wr(pic_wr),
    .i_index(i_pic_index),
    .i_word(i_pic_word),
    .o_record(pic)
  );

  assign width_r        = pic.width;
  assign height_r       = pic.height;
  assign log2_ctb_r     = pic.log2_ctb;
  assign depth_luma_r   = pic.bit_depth_luma;
  assign depth_chroma_r = pic.bit_depth_chroma;
  assign strong_r       = pic.strong_intra_smoothing;
  assign constrained_r  = pic.constrained_intra_pred;

  // CTU context

  ctu_info_t   ctu_r;
  logic        cur_buf_r;
  logic [6:0]  ctb_size;
  logic [12:0] origin_x;
  logic [11:0] origin_y;
  logic [6:0]  rows_in_pic;
  logic [6:0]  columns_in_pic;

  assign ctb_size = 7'd1 << log2_ctb_r;
  assign origin_x = 13'(ctu_r.ctb_x) << log2_ctb_r;
  assign origin_y = 12'(ctu_r.ctb_y) << log2_ctb_r;

  // luma rows and columns of the CTB inside the picture
  always_comb begin
    logic [13:0] right;
    logic [12:0] bottom;
    right  = 14'(origin_x) + 14'(ctb_size);
    bottom = 13'(origin_y) + 13'(ctb_size);
    columns_in_pic = right > 14'(width_r) ? 7'(width_r - origin_x) : ctb_size;
    rows_in_pic    = bottom > 13'(height_r) ? 7'(height_r - origin_y) : ctb_size;
  end

  // last CU record
  logic [3:0]  cu_x_r;
  logic [3:0]  cu_y_r;
  logic [2:0]  cu_log2_r;
  pred_mode_e  cu_mode_r;

  // a PCM CU waits for empty slots, because it marks its area as decoded at once. An inter CU also waits
  // until every block before it is written.
  always_comb begin
    o_dispatch_take = state_r == M_CU && i_pred_is_tu && i_dispatch_room
                    && !(i_resid_valid && i_resid_kind == K_ABORT);
    o_cu_take       = state_r == M_CU && i_pred_is_cu
                    && (i_head_cu_mode == PRED_INTRA || (i_dispatch_empty && (i_head_cu_mode == PRED_PCM || i_tu_idle)));
  end

  always_comb begin
    state_nxt    = state_r;
    o_pred_pop     = 1'b0;
    o_resid_pop    = i_tu_resid_pop;
    o_ipred_pop    = 1'b0;
    o_corner_start = 1'b0;
    o_copy_start   = 1'b0;
    o_out_cmd_push = 1'b0;
    o_out_cmd = '0;

    case (state_r)
      M_IDLE: begin
        if (i_pred_valid) begin
          case (i_pred_kind)
            K_CTU: begin
              o_pred_pop  = 1'b1;
              state_nxt = M_CTU_WAIT;
            end
            K_PIC_END: begin
              o_pred_pop  = 1'b1;
              state_nxt = M_PIC_END;
            end
            default: begin
              o_pred_pop = 1'b1;
            end
          endcase
        end
      end

      M_CTU_WAIT: begin
        if (i_resid_valid && i_resid_kind != K_CTU) begin
          o_resid_pop = 1'b1;
        end
        if (i_ipred_valid && i_ipred_kind != K_CTU) begin
          o_ipred_pop = 1'b1;
        end
        if (i_resid_valid && i_resid_kind == K_CTU && i_ipred_valid && i_ipred_kind == K_CTU && !i_buf_busy[cur_buf_r]) begin
          o_resid_pop    = 1'b1;
          o_ipred_pop    = 1'b1;
          o_corner_start = 1'b1;
          state_nxt    = M_CORNER;
        end
      end

      M_CORNER: begin
        if (i_corner_done) begin
          state_nxt = M_CU;
        end
      end

      M_CU: begin
        if ((i_resid_valid && i_resid_kind == K_ABORT) || (i_ipred_valid && i_ipred_kind == K_ABORT)
            || (i_pred_valid && i_pred_kind == K_ABORT)) begin
          state_nxt = M_ABORT;
        end else begin
          if (o_dispatch_take) begin
            o_pred_pop = 1'b1;
          end
          if (o_cu_take) begin
            o_pred_pop = 1'b1;
            if (i_head_cu_mode == PRED_INTER || i_head_cu_mode == PRED_SKIP) begin
              state_nxt = M_INTER;
            end
          end
          if (i_pred_valid && i_pred_kind == K_CTU_END && i_dispatch_empty && i_tu_idle) begin
            if (i_resid_valid && i_resid_kind == K_CTU_END && i_ipred_valid && i_ipred_kind == K_CTU_END) begin
              o_pred_pop   = 1'b1;
              o_resid_pop  = 1'b1;
              o_ipred_pop  = 1'b1;
              o_copy_start = 1'b1;
              state_nxt  = M_COPY;
            end
          end else if (i_pred_valid && i_pred_kind != K_DATA && i_pred_kind != K_CTU_END) begin
            o_pred_pop = 1'b1;
          end
          if (i_recon_wants_resid && i_resid_valid && !i_resid_is_row) begin
            state_nxt = M_ABORT;
          end
        end
      end

      M_INTER: begin
        if (i_ipred_valid && i_ipred_kind == K_ABORT) begin
          state_nxt = M_ABORT;
        end else if (i_ipred_is_pu && !i_pu_open) begin
          o_ipred_pop = 1'b1;
        end else if (i_ipred_is_sample && i_pu_open) begin
          o_ipred_pop = 1'b1;
          if (i_inter_cu_last) begin
            state_nxt = M_CU;
          end
        end else if (i_ipred_valid && !i_ipred_is_pu && !i_ipred_is_sample) begin
          state_nxt = M_CU;
        end
      end

      M_COPY: begin
        if (i_copy_done && i_out_cmd_ready) begin
          o_out_cmd_push         = 1'b1;
          o_out_cmd.buffer  = cur_buf_r;
          o_out_cmd.info    = ctu_r;
          o_out_cmd.log2_ctb = log2_ctb_r;
          o_out_cmd.rows    = rows_in_pic;
          o_out_cmd.columns = columns_in_pic;
          state_nxt            = M_IDLE;
        end
      end

      M_PIC_END: begin
        if (i_resid_valid && i_resid_kind != K_PIC_END) begin
          o_resid_pop = 1'b1;
        end
        if (i_ipred_valid && i_ipred_kind != K_PIC_END) begin
          o_ipred_pop = 1'b1;
        end
        if (i_resid_valid && i_resid_kind == K_PIC_END && i_ipred_valid && i_ipred_kind == K_PIC_END && i_out_cmd_ready) begin
          o_resid_pop            = 1'b1;
          o_ipred_pop            = 1'b1;
          o_out_cmd_push         = 1'b1;
          o_out_cmd.pic_end = 1'b1;
          state_nxt            = M_IDLE;
        end
      end

      default: begin
        // drop the rest of the CTU from every stream up to its abort record
        if (!abort_pred_r && i_pred_valid) begin
          o_pred_pop = 1'b1;
        end
        if (!abort_resid_r && i_resid_valid) begin
          o_resid_pop = 1'b1;
        end
        if (!abort_ipred_r && i_ipred_valid) begin
          o_ipred_pop = 1'b1;
        end
        if (abort_pred_r && abort_resid_r && abort_ipred_r && i_tu_idle && !i_dispatch_busy) begin
          state_nxt = M_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= M_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // abort bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_pred_r  <= 1'b0;
      abort_resid_r <= 1'b0;
      abort_ipred_r <= 1'b0;
    end else if (state_r != M_ABORT) begin
      abort_pred_r  <= 1'b0;
      abort_resid_r <= 1'b0;
      abort_ipred_r <= 1'b0;
    end else begin
      if (o_pred_pop && i_pred_kind == K_ABORT) begin
        abort_pred_r <= 1'b1;
      end
      if (o_resid_pop && i_resid_kind == K_ABORT) begin
        abort_resid_r <= 1'b1;
      end
      if (o_ipred_pop && i_ipred_kind == K_ABORT) begin
        abort_ipred_r <= 1'b1;
      end
    end
  end

  // CTU and CU context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_buf_r <= 1'b0;
    end else if (o_out_cmd_push && !o_out_cmd.pic_end) begin
      cur_buf_r <= !cur_buf_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == M_IDLE && i_pred_valid && i_pred_kind == K_CTU) begin
      ctu_r <= i_head_ctu;
    end
    if (o_cu_take) begin
      cu_x_r    <= i_head_cu_x;
      cu_y_r    <= i_head_cu_y;
      cu_log2_r <= i_head_cu_log2;
      cu_mode_r <= i_head_cu_mode;
    end
  end

  assign o_ctu_start      = state_r == M_IDLE && i_pred_valid && i_pred_kind == K_CTU;
  assign o_cu_active      = state_r == M_CU;
  assign o_inter_active   = state_r == M_INTER;
  assign o_inter_done     = state_r == M_INTER && state_nxt == M_CU;
  assign o_abort          = state_r == M_ABORT;
  assign o_width          = width_r;
  assign o_height         = height_r;
  assign o_depth_luma     = depth_luma_r;
  assign o_depth_chroma   = depth_chroma_r;
  assign o_strong         = strong_r;
  assign o_constrained    = constrained_r;
  assign o_ctb_x          = ctu_r.ctb_x;
  assign o_ctb_y          = ctu_r.ctb_y;
  assign o_avail_left     = ctu_r.avail_left;
  assign o_avail_up       = ctu_r.avail_up;
  assign o_avail_up_left  = ctu_r.avail_up_left;
  assign o_avail_up_right = ctu_r.avail_up_right;
  assign o_cur_buf        = cur_buf_r;
  assign o_ctb_size       = ctb_size;
  assign o_origin_x       = origin_x;
  assign o_origin_y       = origin_y;
  assign o_rows_in_pic    = rows_in_pic;
  assign o_columns_in_pic = columns_in_pic;
  assign o_cu_x           = cu_x_r;
  assign o_cu_y           = cu_y_r;
  assign o_cu_log2        = cu_log2_r;
  assign o_cu_mode        = cu_mode_r;


`ifndef SYNTHESIS
  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_pred_pop |-> i_pred_valid) and (o_resid_pop |-> i_resid_valid) and (o_ipred_pop |-> i_ipred_valid);
  endproperty
  assert property (p_pop_valid);

  property p_one_pred_record;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_dispatch_take && o_cu_take);
  endproperty
  assert property (p_one_pred_record);

  property p_cmd_room;
    @(posedge i_clk) disable iff (!i_rst_n) o_out_cmd_push |-> i_out_cmd_ready;
  endproperty
  assert property (p_cmd_room);

  // blocks are handed on only while a CTU is being decoded
  property p_take_in_ctu;
    @(posedge i_clk) disable iff (!i_rst_n) o_dispatch_take || o_cu_take |-> state_r == M_CU;
  endproperty
  assert property (p_take_in_ctu);
`endif

endmodule
