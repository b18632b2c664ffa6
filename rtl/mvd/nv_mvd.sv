module nv_mvd #(
  parameter int unsigned NUM_STREAMS = 16,
  parameter int unsigned MAX_PIC_WIDTH = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_cu_valid,
  output logic o_cu_ready,
  input  nv_pkg::cu_rec_t i_cu,
  output logic o_mf_rd_req_valid,
  input  logic i_mf_rd_req_ready,
  output nv_axi_pkg::mem_rd_req_t o_mf_rd_req,
  input  logic i_mf_rd_data_valid,
  input  nv_axi_pkg::mem_rd_data_t i_mf_rd_data,
  input  nv_pkg::watermark_t i_wm,
  output logic o_mv_valid,
  input  logic i_mv_ready,
  output nv_pkg::mv_rec_t o_mv,
  output logic o_motion_edge_valid,
  input  logic i_motion_edge_ready,
  output nv_pkg::edge_rec_t o_motion_edge,
  output logic o_mf_valid,
  input  logic i_mf_ready,
  output nv_pkg::mf_rec_t o_mf
);

  import nv_pkg::*;
  import nv_mvd_pkg::*;

  localparam int unsigned IN_DEPTH     = 4;
  localparam int unsigned LINE_DEPTH   = (MAX_PIC_WIDTH + CTB_MAX - 1) / CTB_MAX * UNITS;
  localparam int unsigned COLUMN_DEPTH = (MAX_PIC_HEIGHT + CTB_MAX - 1) / CTB_MAX * UNITS;
  localparam int unsigned LINE_W       = $clog2(LINE_DEPTH);
  localparam int unsigned COLUMN_W     = $clog2(COLUMN_DEPTH);

  typedef enum logic [3:0] {
    M_IDLE,
    M_SETUP,
    M_COL_WAIT,
    M_CTU,
    M_PU,
    M_PU_OUT,
    M_ABORT_OPEN,
    M_ABORT
  } mvd_state_e;

  nbr_src_e pu_rd_src;

  // input FIFO
  logic    head_valid;
  logic    head_pop;
  cu_rec_t head;
  logic [$clog2(IN_DEPTH+1)-1:0] in_count;

  nv_fifo #(
    .WIDTH($bits(cu_rec_t)),
    .DEPTH(IN_DEPTH)
  ) u_in (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_cu_valid),
    .o_push_ready(o_cu_ready),
    .i_push_data(i_cu),
    .o_pop_valid(head_valid),
    .i_pop_ready(head_pop),
    .o_pop_data(head),
    .o_count(in_count)
  );

  param_beat_t head_beat;
  ctu_info_t   head_info;
  cu_pu_t      head_pu;

  assign head_beat = param_beat_t'(head.payload[BEAT_W-1:0]);
  assign head_info = ctu_info_t'(head.payload[CTU_INFO_W-1:0]);
  assign head_pu   = cu_pu_t'(head.payload[$bits(cu_pu_t)-1:0]);

  // outputs through register slices
  logic      mv_push;
  logic      mv_in_ready;
  mv_rec_t   mv_data;
  logic      edge_push;
  logic      edge_in_ready;
  edge_rec_t edge_data;
  logic      mf_push;
  logic      mf_in_ready;
  mf_rec_t   mf_data;

  nv_skid #(.WIDTH($bits(mv_rec_t))) u_mv_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(mv_push),
    .o_ready(mv_in_ready),
    .i_data(mv_data),
    .o_valid(o_mv_valid),
    .i_ready(i_mv_ready),
    .o_data(o_mv)
  );

  nv_skid #(.WIDTH($bits(edge_rec_t))) u_edge_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(edge_push),
    .o_ready(edge_in_ready),
    .i_data(edge_data),
    .o_valid(o_motion_edge_valid),
    .i_ready(i_motion_edge_ready),
    .o_data(o_motion_edge)
  );

  nv_skid #(.WIDTH($bits(mf_rec_t))) u_mf_out (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(mf_push),
    .o_ready(mf_in_ready),
    .i_data(mf_data),
    .o_valid(o_mf_valid),
    .i_ready(i_mf_ready),
    .o_data(o_mf)
  );

  // picture and slice parameters
  /* verilator lint_off UNUSEDSIGNAL */
  pic_param_t   pic;
  slice_param_t slice;
  ctu_info_t    ctu_r;
  ctu_info_t    pass_ctu_r;
  cu_pu_t       pu_r;
  ref_entry_t   col_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  mvd_state_e state_r;
  mvd_state_e state_nxt;
  logic       ctu_take;
  ref_info_t [1:0][MAX_REFS-1:0] refs;
  logic no_backward;
  logic setup_last;

  nv_mvd_refs u_refs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_pic_beat(head_pop && head.kind == K_PIC && state_r == M_IDLE),
    .i_slice_beat(head_pop && head.kind == K_SLICE && state_r == M_IDLE),
    .i_beat(head_beat),
    .i_setup(state_r == M_SETUP),
    .o_setup_last(setup_last),
    .o_pic(pic),
    .o_slice(slice),
    .o_refs(refs),
    .o_no_backward(no_backward)
  );

  // CTB state
  logic         bank_r;
  logic [127:0] v_pu_r;
  logic [127:0] h_pu_r;

  logic [6:0]     ctb_size;
  logic [X_W-1:0] ctb_x0;
  logic [Y_W-1:0] ctb_y0;
  logic           slice_inter;
  logic           slice_col;
  logic           slice_valid_r;
  logic           col_needed;

  assign ctb_size    = 7'd1 << pic.log2_ctb;
  assign ctb_x0      = X_W'(ctu_r.ctb_x) << pic.log2_ctb;
  assign ctb_y0      = Y_W'(ctu_r.ctb_y) << pic.log2_ctb;
  assign slice_inter = slice.slice_type != SLICE_I;
  // a picture concealed whole brings no slice, and the held one names another picture's references
  assign slice_col   = slice_valid_r && slice_inter && slice.temporal_mvp_enabled && !col_entry.grey;
  assign col_needed  = slice_col && !head_info.concealed;

  // collocated motion
  logic       col_take_ok;
  logic       col_ready;
  logic       col_tmvp;
  mf_entry_t  col_rd_entry;
  logic [4:0] col_rd_addr;

  assign col_entry = (slice.slice_type == SLICE_B && !slice.collocated_from_l0)
                   ? slice.list1[slice.collocated_ref_idx] : slice.list0[slice.collocated_ref_idx];

  nv_mvd_col u_col (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_head_ctu(state_r == M_IDLE && head_valid && head.kind == K_CTU),
    .i_head(head_info),
    .i_take(ctu_take),
    .i_ctu(ctu_r),
    .i_running(state_r == M_CTU || state_r == M_PU || state_r == M_PU_OUT),
    .i_params(head_pop && (head.kind == K_PIC || head.kind == K_SLICE)),
    .i_slice_col(slice_col),
    .o_take_ok(col_take_ok),
    .o_ready(col_ready),
    .o_tmvp(col_tmvp),
    .i_job(pic.job),
    .i_col_pic(pic.refs[col_entry.slot]),
    .i_log2_ctb(pic.log2_ctb),
    .i_width(pic.width),
    .i_height(pic.height),
    .i_wm(i_wm),
    .o_req_valid(o_mf_rd_req_valid),
    .i_req_ready(i_mf_rd_req_ready),
    .o_req(o_mf_rd_req),
    .i_data_valid(i_mf_rd_data_valid),
    .i_data(i_mf_rd_data),
    .i_rd_en(pu_rd_src == SRC_COL),
    .i_rd_addr(col_rd_addr),
    .o_rd_entry(col_rd_entry)
  );

  // PU derivation
  logic     pu_start;
  logic     pu_busy;
  logic     pu_done;
  pu_job_t  pu_job;
  logic [9:0] pu_rd_addr;
  motion_t  pu_rd_motion;
  motion_t  pu_motion;
  mv_pu_t   pu_out;
  mv_pu_t   pu_out_r;
  logic [UNITS*UNITS-1:0] decoded;

  assign pu_job.cu    = head_pu;
  assign pu_job.ctb_x = ctu_r.ctb_x;
  assign pu_job.ctb_y = ctu_r.ctb_y;
  assign col_rd_addr  = pu_rd_addr[4:0];

  nv_mvd_pu u_pu (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(pu_start),
    .i_job(pu_job),
    .o_busy(pu_busy),
    .i_width(pic.width),
    .i_height(pic.height),
    .i_log2_ctb(pic.log2_ctb),
    .i_log2_merge_level(pic.log2_parallel_merge_level),
    .i_slice_type(slice.slice_type),
    .i_max_merge_cand(slice.max_num_merge_cand),
    .i_num_ref_l0(slice.num_ref_idx_l0),
    .i_num_ref_l1(slice.num_ref_idx_l1),
    .i_tmvp(col_tmvp),
    .i_col_from_l0(slice.collocated_from_l0),
    .i_no_backward(no_backward),
    .i_refs(refs),
    .i_avail_left(ctu_r.avail_left),
    .i_avail_up(ctu_r.avail_up),
    .i_avail_up_left(ctu_r.avail_up_left),
    .i_avail_up_right(ctu_r.avail_up_right),
    .i_decoded(decoded),
    .o_rd_src(pu_rd_src),
    .o_rd_addr(pu_rd_addr),
    .i_rd_motion(pu_rd_motion),
    .i_rd_col(col_rd_entry),
    .o_done(pu_done),
    .o_motion(pu_motion),
    .o_pu(pu_out)
  );

  // end-of-CTB pass, overlapped with the next CTB's PUs
  logic    pass_start;
  logic    pass_idle;
  logic    left_in_pass;
  logic    pass_edge_valid;
  edge_rec_t pass_edge;
  logic    pass_mf_valid;
  mf_rec_t pass_mf;
  logic [UNITS*UNITS-1:0] pass_map;
  logic    store_busy;
  logic    line_busy;
  logic    column_busy;
  logic    pass_store_rd_en;
  logic [UNIT_IDX_W-1:0] pass_store_addr;
  logic    pass_line_rd_en;
  logic [LINE_W-1:0]   pass_line_rd_addr;
  logic    pass_column_rd_en;
  logic [COLUMN_W-1:0] pass_column_rd_addr;
  logic    pass_line_wr_en;
  logic [LINE_W-1:0]   pass_line_wr_addr;
  logic    pass_column_wr_en;
  logic [COLUMN_W-1:0] pass_column_wr_addr;
  motion_t pass_wr_data;
  logic    pass_corner_en;
  motion_t pass_corner;
  motion_t pass_store_q;
  motion_t line_q;
  motion_t column_q;

  assign left_in_pass = !pass_idle && pass_ctu_r.ctb_y == ctu_r.ctb_y
                        && (CTB_X_W + 1)'(pass_ctu_r.ctb_x) + 1'b1 == (CTB_X_W + 1)'(ctu_r.ctb_x);

  nv_mvd_pass #(
    .LINE_DEPTH(LINE_DEPTH),
    .COLUMN_DEPTH(COLUMN_DEPTH)
  ) u_pass (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(pass_start),
    .o_idle(pass_idle),
    .i_info(pass_ctu_r),
    .i_ctb_x(pass_ctu_r.ctb_x),
    .i_ctb_y(pass_ctu_r.ctb_y),
    .i_log2_ctb(pic.log2_ctb),
    .i_width(pic.width),
    .i_height(pic.height),
    .i_inter_map(pass_map),
    .i_refs(refs),
    .i_v_pu(v_pu_r),
    .i_h_pu(h_pu_r),
    .i_store_busy(store_busy),
    .i_line_busy(line_busy),
    .i_column_busy(column_busy),
    .o_store_rd_en(pass_store_rd_en),
    .o_store_addr(pass_store_addr),
    .i_store_q(pass_store_q),
    .o_line_rd_en(pass_line_rd_en),
    .o_line_rd_addr(pass_line_rd_addr),
    .i_line_q(line_q),
    .o_column_rd_en(pass_column_rd_en),
    .o_column_rd_addr(pass_column_rd_addr),
    .i_column_q(column_q),
    .o_line_wr_en(pass_line_wr_en),
    .o_line_wr_addr(pass_line_wr_addr),
    .o_column_wr_en(pass_column_wr_en),
    .o_column_wr_addr(pass_column_wr_addr),
    .o_wr_data(pass_wr_data),
    .o_corner_en(pass_corner_en),
    .o_corner(pass_corner),
    .o_edge_valid(pass_edge_valid),
    .i_edge_ready(edge_in_ready),
    .o_edge(pass_edge),
    .o_mf_valid(pass_mf_valid),
    .i_mf_ready(mf_in_ready),
    .o_mf(pass_mf)
  );

  // CTU store banks, above line, column buffer and the PU writer
  logic wr_start;
  logic wr_active;
  logic wr_free;

  nv_mvd_store #(
    .LINE_DEPTH(LINE_DEPTH),
    .COLUMN_DEPTH(COLUMN_DEPTH)
  ) u_store (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_log2_ctb(pic.log2_ctb),
    .i_width(pic.width),
    .i_height(pic.height),
    .i_ctb_x0(ctb_x0),
    .i_ctb_y0(ctb_y0),
    .i_bank(bank_r),
    .i_ctu_open(ctu_take),
    .i_pass_start(pass_start),
    .i_left_in_pass(left_in_pass),
    .i_wr_start(wr_start),
    .i_wr_motion(pu_motion),
    .i_wr_pu(pu_r),
    .o_wr_active(wr_active),
    .o_wr_free(wr_free),
    .i_rd_src(pu_rd_src),
    .i_rd_addr(pu_rd_addr),
    .o_rd_motion(pu_rd_motion),
    .o_decoded(decoded),
    .o_pass_map(pass_map),
    .o_store_busy(store_busy),
    .o_line_busy(line_busy),
    .o_column_busy(column_busy),
    .i_pass_store_rd_en(pass_store_rd_en),
    .i_pass_store_addr(pass_store_addr),
    .o_pass_store_q(pass_store_q),
    .i_pass_line_rd_en(pass_line_rd_en),
    .i_pass_line_rd_addr(pass_line_rd_addr),
    .o_line_q(line_q),
    .i_pass_column_rd_en(pass_column_rd_en),
    .i_pass_column_rd_addr(pass_column_rd_addr),
    .o_column_q(column_q),
    .i_line_wr_en(pass_line_wr_en),
    .i_line_wr_addr(pass_line_wr_addr),
    .i_column_wr_en(pass_column_wr_en),
    .i_column_wr_addr(pass_column_wr_addr),
    .i_wr_data(pass_wr_data),
    .i_corner_en(pass_corner_en),
    .i_corner(pass_corner)
  );

  // prediction-block edges of a PU on the 8x8 grid
  function automatic logic [127:0] pb_edges(input logic [5:0] pos, input logic [5:0] along, input logic [6:0] length);
    logic [127:0] bits;
    bits = '0;
    if (pos[2:0] == 3'd0) begin
      for (int s = 0; s < 16; s++) begin
        if (7'(s * 4) >= 7'(along) && 7'(s * 4) < 7'(along) + length) begin
          bits[16 * pos[5:3] + s] = 1'b1;
        end
      end
    end
    return bits;
  endfunction

  // concealed CTB: zero motion from the concealment reference, clipped to the picture
  mv_pu_t conceal_pu;

  always_comb begin
    logic [X_W-1:0] width_left;
    logic [Y_W-1:0] height_left;
    width_left  = pic.width - ctb_x0;
    height_left = pic.height - ctb_y0;
    conceal_pu            = '0;
    conceal_pu.w          = width_left < X_W'(ctb_size) ? 7'(width_left) : ctb_size;
    conceal_pu.h          = height_left < Y_W'(ctb_size) ? 7'(height_left) : ctb_size;
    conceal_pu.pred_l0    = 1'b1;
    conceal_pu.ref_l0     = '{grey: pic.conceal_grey, slot: pic.conceal_slot};
    conceal_pu.last_in_cu = 1'b1;
  end

  // a CTB waits for the pass of the one before when that pass writes line entries it reads; a left
  // neighbour is read from the pass's own bank instead
  logic pass_blocks;
  logic head_right_of_pass;

  assign head_right_of_pass = pass_ctu_r.ctb_y == head_info.ctb_y
                              && (CTB_X_W + 1)'(pass_ctu_r.ctb_x) + 1'b1 == (CTB_X_W + 1)'(head_info.ctb_x);
  assign pass_blocks = !pass_idle && !head_right_of_pass
                       && (pass_ctu_r.ctb_y == head_info.ctb_y
                           || ((CTB_Y_W + 1)'(pass_ctu_r.ctb_y) + 1'b1 == (CTB_Y_W + 1)'(head_info.ctb_y)
                               && (pass_ctu_r.ctb_x == head_info.ctb_x
                                   || (CTB_X_W + 1)'(pass_ctu_r.ctb_x) == (CTB_X_W + 1)'(head_info.ctb_x) + 1'b1)));

  // main sequence
  logic all_ready;
  logic pu_inter;

  assign all_ready  = mv_in_ready && edge_in_ready && mf_in_ready;
  assign pu_inter   = head_pu.pred_mode == PRED_INTER || head_pu.pred_mode == PRED_SKIP;
  assign ctu_take   = state_r == M_IDLE && head_valid && head.kind == K_CTU && mv_in_ready && col_take_ok
                      && !pass_blocks;

  always_comb begin
    state_nxt  = state_r;
    head_pop   = 1'b0;
    mv_push    = 1'b0;
    mv_data    = '0;
    edge_push  = pass_edge_valid;
    edge_data  = pass_edge;
    mf_push    = pass_mf_valid;
    mf_data    = pass_mf;
    pu_start   = 1'b0;
    pass_start = 1'b0;
    wr_start   = 1'b0;

    case (state_r)
      M_IDLE: begin
        if (head_valid) begin
          case (head.kind)
            K_AUX: begin
              if (mv_in_ready) begin
                head_pop = 1'b1;
                mv_push  = 1'b1;
                mv_data  = '{kind: K_AUX, payload: MV_PAYLOAD_W'(head_beat)};
              end
            end
            // the pass reads the picture and slice parameters, so they change only once it is done
            K_PIC: begin
              if (mv_in_ready && pass_idle) begin
                head_pop = 1'b1;
                mv_push  = 1'b1;
                mv_data  = '{kind: K_PIC, payload: MV_PAYLOAD_W'(head_beat)};
              end
            end
            K_SLICE: begin
              if (mv_in_ready && pass_idle) begin
                head_pop = 1'b1;
                mv_push  = 1'b1;
                mv_data  = '{kind: K_SLICE, payload: MV_PAYLOAD_W'(head_beat)};
                if (head_beat.index == PARAM_IDX_W'(SLICE_PARAM_BEATS - 1)) begin
                  state_nxt = M_SETUP;
                end
              end
            end
            K_CTU: begin
              if (ctu_take) begin
                head_pop  = 1'b1;
                mv_push   = 1'b1;
                mv_data   = '{kind: K_CTU, payload: MV_PAYLOAD_W'(head_info)};
                state_nxt = col_needed ? M_COL_WAIT : M_CTU;
              end
            end
            K_PIC_END: begin
              if (all_ready && pass_idle) begin
                head_pop  = 1'b1;
                mv_push   = 1'b1;
                edge_push = 1'b1;
                mf_push   = 1'b1;
                mv_data   = '{kind: K_PIC_END, payload: '0};
                edge_data = '{kind: K_PIC_END, beat_kind: EDGE_V_PU, payload: '0};
                mf_data   = '{kind: K_PIC_END, payload: '0};
              end
            end
            default: begin
              head_pop = 1'b1;
            end
          endcase
        end
      end

      M_SETUP: begin
        if (setup_last) begin
          state_nxt = M_IDLE;
        end
      end

      M_COL_WAIT: begin
        if (col_ready) begin
          state_nxt = M_CTU;
        end
      end

      M_CTU: begin
        if (head_valid) begin
          case (head.kind)
            K_DATA: begin
              if (ctu_r.concealed) begin
                if (mv_in_ready) begin
                  head_pop = 1'b1;
                  mv_push  = 1'b1;
                  mv_data  = '{kind: K_DATA, payload: MV_PAYLOAD_W'(conceal_pu)};
                end
              end else if (!pu_inter) begin
                head_pop = 1'b1;
              end else begin
                head_pop  = 1'b1;
                pu_start  = 1'b1;
                state_nxt = M_PU;
              end
            end
            // the CTB's bank goes to the pass, and the next CTB takes the other one
            K_CTU_END: begin
              if (!wr_active && pass_idle && mv_in_ready) begin
                head_pop   = 1'b1;
                mv_push    = 1'b1;
                mv_data    = '{kind: K_CTU_END, payload: '0};
                pass_start = 1'b1;
                state_nxt  = M_IDLE;
              end
            end
            K_ABORT: begin
              if (!wr_active && pass_idle) begin
                head_pop  = 1'b1;
                state_nxt = M_ABORT_OPEN;
              end
            end
            default: begin
              head_pop = 1'b1;
            end
          endcase
        end
      end

      // a finished PU goes out and to the writer, and the next inter PU starts in the same cycle
      M_PU: begin
        if (pu_done) begin
          state_nxt = M_PU_OUT;
          if (mv_in_ready && wr_free) begin
            mv_push   = 1'b1;
            mv_data   = '{kind: K_DATA, payload: MV_PAYLOAD_W'(pu_out)};
            wr_start  = 1'b1;
            state_nxt = M_CTU;
            if (head_valid && head.kind == K_DATA && !ctu_r.concealed && pu_inter) begin
              head_pop  = 1'b1;
              pu_start  = 1'b1;
              state_nxt = M_PU;
            end
          end
        end
      end

      M_PU_OUT: begin
        if (mv_in_ready && wr_free) begin
          mv_push   = 1'b1;
          mv_data   = '{kind: K_DATA, payload: MV_PAYLOAD_W'(pu_out_r)};
          wr_start  = 1'b1;
          state_nxt = M_CTU;
        end
      end

      // an aborted CTB sends K_CTU on the streams the pass would have framed, then K_ABORT on all three
      M_ABORT_OPEN: begin
        if (edge_in_ready && mf_in_ready) begin
          edge_push = 1'b1;
          mf_push   = 1'b1;
          edge_data = '{kind: K_CTU, beat_kind: EDGE_V_PU, payload: EDGE_PAYLOAD_W'(ctu_r)};
          mf_data   = '{kind: K_CTU, payload: MF_PAYLOAD_W'(ctu_r)};
          state_nxt = M_ABORT;
        end
      end

      M_ABORT: begin
        if (all_ready) begin
          mv_push   = 1'b1;
          edge_push = 1'b1;
          mf_push   = 1'b1;
          mv_data   = '{kind: K_ABORT, payload: '0};
          edge_data = '{kind: K_ABORT, beat_kind: EDGE_V_PU, payload: '0};
          mf_data   = '{kind: K_ABORT, payload: '0};
          state_nxt = M_IDLE;
        end
      end

      default: state_nxt = M_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= M_IDLE;
      bank_r        <= 1'b0;
      slice_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (pass_start) begin
        bank_r <= ~bank_r;
      end
      if (head_pop && state_r == M_IDLE && head.kind == K_PIC) begin
        slice_valid_r <= 1'b0;
      end else if (head_pop && state_r == M_IDLE && head.kind == K_SLICE) begin
        slice_valid_r <= 1'b1;
      end
    end
  end

  // CTU state
  always_ff @(posedge i_clk) begin
    if (ctu_take) begin
      ctu_r  <= head_info;
      v_pu_r <= '0;
      h_pu_r <= '0;
    end
    if (pass_start) begin
      pass_ctu_r <= ctu_r;
    end
    if ((state_r == M_CTU || state_r == M_PU) && head_valid && head.kind == K_DATA && head_pop && !ctu_r.concealed) begin
      pu_r   <= head_pu;
      // the picture's own left and top edges are no block boundaries
      v_pu_r <= v_pu_r | (pb_edges(head_pu.pu_x, head_pu.pu_y, head_pu.pu_h) & ~(ctu_r.ctb_x == '0 ? 128'hffff : '0));
      h_pu_r <= h_pu_r | (pb_edges(head_pu.pu_y, head_pu.pu_x, head_pu.pu_w) & ~(ctu_r.ctb_y == '0 ? 128'hffff : '0));
    end
    if (pu_done) begin
      pu_out_r <= pu_out;
    end
  end

`ifndef SYNTHESIS
  property p_in_bound;
    @(posedge i_clk) disable iff (!i_rst_n) in_count <= ($clog2(IN_DEPTH+1))'(IN_DEPTH);
  endproperty
  assert property (p_in_bound);

  property p_pu_one;
    @(posedge i_clk) disable iff (!i_rst_n) pu_start |-> !pu_busy;
  endproperty
  assert property (p_pu_one);

  // a PU's motion is in the store before the end-of-CTB pass or an abort
  property p_writer_done;
    @(posedge i_clk) disable iff (!i_rst_n) (pass_start || state_r == M_ABORT) |-> !wr_active;
  endproperty
  assert property (p_writer_done);

  // the edge and mf streams belong to the pass while it runs
  property p_one_framer;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == M_ABORT_OPEN || state_r == M_ABORT || (state_r == M_IDLE && head_pop && head.kind == K_PIC_END))
      |-> !(pass_edge_valid || pass_mf_valid);
  endproperty
  assert property (p_one_framer);

`endif

endmodule
