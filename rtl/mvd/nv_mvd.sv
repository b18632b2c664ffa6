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
  output nv_pkg::mf_rec_t o_mf,
  output logic o_err_valid,
  output nv_pkg::err_event_t o_err
);

  import nv_pkg::*;
  import nv_mvd_pkg::*;

  localparam int unsigned IN_DEPTH     = 4;
  localparam int unsigned LINE_DEPTH   = (MAX_PIC_WIDTH + CTB_MAX - 1) / CTB_MAX * UNITS;
  localparam int unsigned COLUMN_DEPTH = (MAX_PIC_HEIGHT + CTB_MAX - 1) / CTB_MAX * UNITS;
  localparam int unsigned LINE_W       = $clog2(LINE_DEPTH);
  localparam int unsigned COLUMN_W     = $clog2(COLUMN_DEPTH);
  localparam int unsigned PIC_BITS     = PIC_PARAM_BEATS * PARAM_W;
  localparam int unsigned SLICE_BITS   = SLICE_PARAM_BEATS * PARAM_W;

  typedef enum logic [3:0] {
    M_IDLE,
    M_SETUP,
    M_CTU_OPEN,
    M_COL_WAIT,
    M_CTU,
    M_PU,
    M_PU_OUT,
    M_PASS,
    M_EDGES,
    M_CTU_CLOSE,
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

  // the whole parameter records are kept; this unit reads some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PIC_BITS-1:0]   pic_bits_r;
  logic [SLICE_BITS-1:0] slice_bits_r;
  pic_param_t            pic;
  slice_param_t          slice;
  ref_pic_t              setup_pic;
  ctu_info_t             ctu_r;
  cu_pu_t                pu_r;
  ref_entry_t            col_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pic   = pic_param_t'(pic_bits_r[$bits(pic_param_t)-1:0]);
  assign slice = slice_param_t'(slice_bits_r[$bits(slice_param_t)-1:0]);

  // per reference index: picture, long-term state and clipped POC distance
  ref_info_t [1:0][MAX_REFS-1:0] refs_r;
  logic                          no_backward_r;
  logic [4:0]                    setup_r;
  ref_entry_t                    setup_entry;
  logic signed [POC_W-1:0]       setup_diff;
  logic [4:0]                    setup_count;

  assign setup_entry = setup_r[4] ? slice.list1[setup_r[3:0]] : slice.list0[setup_r[3:0]];
  assign setup_pic   = pic.refs[setup_entry.slot];
  assign setup_diff  = $signed(pic.poc) - $signed(setup_pic.poc);
  assign setup_count = setup_r[4] ? slice.num_ref_idx_l1 : slice.num_ref_idx_l0;

  // state
  mvd_state_e state_r;
  mvd_state_e state_nxt;
  logic [UNITS*UNITS-1:0] inter_map_r;
  logic [127:0] v_pu_r;
  logic [127:0] h_pu_r;
  logic [1:0]   edge_beat_r;
  motion_t      corner_r;
  motion_t      write_motion_r;
  logic [3:0]   write_r_r;
  logic [3:0]   write_k_r;
  logic [3:0]   write_r_first;
  logic [3:0]   write_r_last;
  logic [3:0]   write_k_first;
  logic [3:0]   write_k_last;

  // the motion of a finished PU goes into the store one unit a cycle while the next PU is derived, and
  // reads of that PU's units are answered from the writer's registers
  logic         wr_active_r;
  logic         wr_start;
  logic         wr_last;
  logic         wr_free;
  logic [3:0]   wr_r_first_r;
  logic [3:0]   wr_r_last_r;
  logic [3:0]   wr_k_first_r;
  logic [3:0]   wr_k_last_r;
  logic         fwd_valid_r;
  logic [7:0]   pu_rd_addr_r;
  logic         fwd_hit;
  logic [UNITS*UNITS-1:0] fwd_map;

  // the next CTB's collocated prefetch, started while this CTB's pass runs
  logic         col_early_r;

  logic [6:0]     ctb_size;
  logic [X_W-1:0] ctb_x0;
  logic [Y_W-1:0] ctb_y0;
  logic           slice_inter;
  logic           col_needed;
  logic           col_valid_r;

  assign ctb_size    = 7'd1 << pic.log2_ctb;
  assign ctb_x0      = X_W'(ctu_r.ctb_x) << pic.log2_ctb;
  assign ctb_y0      = Y_W'(ctu_r.ctb_y) << pic.log2_ctb;
  assign slice_inter = slice.slice_type != SLICE_I;
  assign col_needed  = slice_inter && slice.temporal_mvp_enabled && !head_info.concealed && !col_entry.grey;

  // collocated motion prefetch
  logic      col_start;
  logic      col_idle;
  logic      col_ready;
  logic      col_bus_error;
  mf_entry_t col_rd_entry;
  logic [4:0] col_rd_addr;

  assign col_entry = (slice.slice_type == SLICE_B && !slice.collocated_from_l0)
                   ? slice.list1[slice.collocated_ref_idx] : slice.list0[slice.collocated_ref_idx];

  nv_mvd_col u_col (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(col_start),
    .o_idle(col_idle),
    .o_ready(col_ready),
    .i_job(pic.job),
    .i_col_pic(pic.refs[col_entry.slot]),
    .i_ctb_x(head_info.ctb_x),
    .i_ctb_y(head_info.ctb_y),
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
    .o_rd_entry(col_rd_entry),
    .o_bus_error(col_bus_error)
  );

  // PU derivation
  logic     pu_start;
  logic     pu_busy;
  logic     pu_done;
  pu_job_t  pu_job;
  logic [9:0] pu_rd_addr;
  nbr_src_e pu_src_r;
  motion_t  pu_rd_motion;
  motion_t  pu_motion;
  mv_pu_t   pu_out;
  mv_pu_t   pu_out_r;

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
    .i_tmvp(col_valid_r),
    .i_col_from_l0(slice.collocated_from_l0),
    .i_no_backward(no_backward_r),
    .i_refs(refs_r),
    .i_avail_left(ctu_r.avail_left),
    .i_avail_up(ctu_r.avail_up),
    .i_avail_up_left(ctu_r.avail_up_left),
    .i_avail_up_right(ctu_r.avail_up_right),
    .i_decoded(inter_map_r | fwd_map),
    .o_rd_src(pu_rd_src),
    .o_rd_addr(pu_rd_addr),
    .i_rd_motion(pu_rd_motion),
    .i_rd_col(col_rd_entry),
    .o_done(pu_done),
    .o_motion(pu_motion),
    .o_pu(pu_out)
  );

  // end-of-CTU pass
  logic    pass_start;
  logic    pass_done;
  logic [UNIT_IDX_W-1:0] pass_store_addr;
  logic [LINE_W-1:0]   pass_line_rd_addr;
  logic [COLUMN_W-1:0] pass_column_rd_addr;
  logic                pass_line_wr_en;
  logic [LINE_W-1:0]   pass_line_wr_addr;
  logic                pass_column_wr_en;
  logic [COLUMN_W-1:0] pass_column_wr_addr;
  motion_t             pass_wr_data;
  logic                pass_corner_en;
  motion_t             pass_corner;
  logic                pass_mf_valid;
  mf_entry_t           pass_mf;
  logic [127:0]        pass_v_mv;
  logic [127:0]        pass_h_mv;
  motion_t             store_q;
  motion_t             line_q;
  motion_t             column_q;

  nv_mvd_pass #(
    .LINE_DEPTH(LINE_DEPTH),
    .COLUMN_DEPTH(COLUMN_DEPTH)
  ) u_pass (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(pass_start),
    .o_done(pass_done),
    .i_ctb_x(ctu_r.ctb_x),
    .i_ctb_y(ctu_r.ctb_y),
    .i_log2_ctb(pic.log2_ctb),
    .i_width(pic.width),
    .i_height(pic.height),
    .i_inter_map(inter_map_r),
    .i_refs(refs_r),
    .o_store_addr(pass_store_addr),
    .i_store_q(store_q),
    .o_line_rd_addr(pass_line_rd_addr),
    .i_line_q(line_q),
    .o_column_rd_addr(pass_column_rd_addr),
    .i_column_q(column_q),
    .o_line_wr_en(pass_line_wr_en),
    .o_line_wr_addr(pass_line_wr_addr),
    .o_column_wr_en(pass_column_wr_en),
    .o_column_wr_addr(pass_column_wr_addr),
    .o_wr_data(pass_wr_data),
    .o_corner_en(pass_corner_en),
    .o_corner(pass_corner),
    .o_mf_valid(pass_mf_valid),
    .i_mf_ready(mf_in_ready),
    .o_mf(pass_mf),
    .o_v_mv(pass_v_mv),
    .o_h_mv(pass_h_mv)
  );

  // CTU motion store, above line and column buffer
  logic                  store_wr_en;
  logic [UNIT_IDX_W-1:0] store_rd_addr;
  logic [LINE_W-1:0]     line_rd_addr;
  logic [COLUMN_W-1:0]   column_rd_addr;
  logic                  in_pass;

  assign in_pass        = state_r == M_PASS;
  assign store_wr_en    = wr_active_r;
  assign store_rd_addr  = in_pass ? pass_store_addr : UNIT_IDX_W'(pu_rd_addr);
  assign line_rd_addr   = in_pass ? pass_line_rd_addr : LINE_W'(pu_rd_addr);
  assign column_rd_addr = in_pass ? pass_column_rd_addr : COLUMN_W'(pu_rd_addr);

  nv_ram_1r1w #(
    .WIDTH(MOTION_W),
    .DEPTH(UNITS * UNITS)
  ) u_store (
    .i_clk(i_clk),
    .i_rd_en(in_pass || (pu_rd_src == SRC_STORE && !fwd_map[UNIT_IDX_W'(pu_rd_addr)])),
    .i_rd_addr(store_rd_addr),
    .o_rd_data(store_q),
    .i_wr_en(store_wr_en),
    .i_wr_addr({write_r_r, write_k_r}),
    .i_wr_data(write_motion_r)
  );

  nv_ram_1r1w #(
    .WIDTH(MOTION_W),
    .DEPTH(LINE_DEPTH)
  ) u_line (
    .i_clk(i_clk),
    .i_rd_en(in_pass || pu_rd_src == SRC_LINE),
    .i_rd_addr(line_rd_addr),
    .o_rd_data(line_q),
    .i_wr_en(pass_line_wr_en),
    .i_wr_addr(pass_line_wr_addr),
    .i_wr_data(pass_wr_data)
  );

  nv_ram_1r1w #(
    .WIDTH(MOTION_W),
    .DEPTH(COLUMN_DEPTH)
  ) u_column (
    .i_clk(i_clk),
    .i_rd_en(in_pass || pu_rd_src == SRC_COLUMN),
    .i_rd_addr(column_rd_addr),
    .o_rd_data(column_q),
    .i_wr_en(pass_column_wr_en),
    .i_wr_addr(pass_column_wr_addr),
    .i_wr_data(pass_wr_data)
  );

  assign fwd_hit = fwd_valid_r && pu_rd_addr_r[7:4] >= wr_r_first_r && pu_rd_addr_r[7:4] <= wr_r_last_r
                   && pu_rd_addr_r[3:0] >= wr_k_first_r && pu_rd_addr_r[3:0] <= wr_k_last_r;

  always_comb begin
    fwd_map = '0;
    for (int row = 0; row < UNITS; row++) begin
      for (int column = 0; column < UNITS; column++) begin
        if (fwd_valid_r && 4'(row) >= wr_r_first_r && 4'(row) <= wr_r_last_r && 4'(column) >= wr_k_first_r
            && 4'(column) <= wr_k_last_r) begin
          fwd_map[row * UNITS + column] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    case (pu_src_r)
      SRC_STORE:  pu_rd_motion = fwd_hit ? write_motion_r : store_q;
      SRC_LINE:   pu_rd_motion = line_q;
      SRC_COLUMN: pu_rd_motion = column_q;
      SRC_CORNER: pu_rd_motion = corner_r;
      default:    pu_rd_motion = '0;
    endcase
  end

  // PU rectangle in 4x4 units, clipped to the picture
  logic [X_W-1:0] pu_right;
  logic [Y_W-1:0] pu_bottom;

  assign pu_right      = ctb_x0 + X_W'(pu_r.pu_x) + X_W'(pu_r.pu_w);
  assign pu_bottom     = ctb_y0 + Y_W'(pu_r.pu_y) + Y_W'(pu_r.pu_h);
  assign write_k_first = pu_r.pu_x[5:2];
  assign write_r_first = pu_r.pu_y[5:2];
  assign write_k_last  = pu_right > pic.width ? 4'(((pic.width - ctb_x0) >> 2) - 1'b1)
                                              : 4'(((7'(pu_r.pu_x) + pu_r.pu_w) >> 2) - 1'b1);
  assign write_r_last  = pu_bottom > pic.height ? 4'(((pic.height - ctb_y0) >> 2) - 1'b1)
                                                : 4'(((7'(pu_r.pu_y) + pu_r.pu_h) >> 2) - 1'b1);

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

  // main sequence
  logic all_ready;
  logic pu_inter;
  logic col_early_start;

  // the head is the next CTB's K_CTU, so the slice and its collocated picture stay
  assign col_early_start = !col_early_r && head_valid && head.kind == K_CTU && col_idle && col_needed;

  assign all_ready = mv_in_ready && edge_in_ready && mf_in_ready;
  assign pu_inter  = head_pu.pred_mode == PRED_INTER || head_pu.pred_mode == PRED_SKIP;
  assign wr_last   = wr_active_r && write_r_r == wr_r_last_r && write_k_r == wr_k_last_r;
  assign wr_free   = !wr_active_r || wr_last;

  always_comb begin
    state_nxt  = state_r;
    head_pop   = 1'b0;
    mv_push    = 1'b0;
    mv_data    = '0;
    edge_push  = 1'b0;
    edge_data  = '0;
    mf_push    = 1'b0;
    mf_data    = '0;
    col_start  = 1'b0;
    pu_start   = 1'b0;
    pass_start = 1'b0;
    wr_start   = 1'b0;

    case (state_r)
      M_IDLE: begin
        if (head_valid) begin
          case (head.kind)
            K_PIC, K_AUX: begin
              if (mv_in_ready) begin
                head_pop = 1'b1;
                mv_push  = 1'b1;
                mv_data  = '{kind: head.kind, payload: MV_PAYLOAD_W'(head_beat)};
              end
            end
            K_SLICE: begin
              if (mv_in_ready) begin
                head_pop = 1'b1;
                mv_push  = 1'b1;
                mv_data  = '{kind: K_SLICE, payload: MV_PAYLOAD_W'(head_beat)};
                if (head_beat.index == PARAM_IDX_W'(SLICE_PARAM_BEATS - 1)) begin
                  state_nxt = M_SETUP;
                end
              end
            end
            K_CTU: begin
              if (all_ready && (col_idle || col_early_r)) begin
                head_pop  = 1'b1;
                mv_push   = 1'b1;
                edge_push = 1'b1;
                mf_push   = 1'b1;
                mv_data   = '{kind: K_CTU, payload: MV_PAYLOAD_W'(head_info)};
                edge_data = '{kind: K_CTU, beat_kind: EDGE_V_PU, payload: EDGE_PAYLOAD_W'(head_info)};
                mf_data   = '{kind: K_CTU, payload: MF_PAYLOAD_W'(head_info)};
                col_start = col_needed && !col_early_r;
                state_nxt = col_needed ? M_COL_WAIT : M_CTU;
              end
            end
            K_PIC_END: begin
              if (all_ready) begin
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
        if (setup_r == 5'd31) begin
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
            K_CTU_END: begin
              if (!wr_active_r) begin
                head_pop   = 1'b1;
                pass_start = 1'b1;
                state_nxt  = M_PASS;
              end
            end
            K_ABORT: begin
              if (!wr_active_r) begin
                head_pop  = 1'b1;
                state_nxt = M_ABORT;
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

      M_PASS: begin
        col_start = col_early_start;
        mf_push = pass_mf_valid && mf_in_ready;
        mf_data = '{kind: K_DATA, payload: MF_PAYLOAD_W'(pass_mf)};
        if (pass_done) begin
          state_nxt = M_EDGES;
        end
      end

      M_EDGES: begin
        col_start = col_early_start;
        if (edge_in_ready) begin
          edge_push = 1'b1;
          edge_data.kind      = K_DATA;
          edge_data.beat_kind = edge_beat_e'(edge_beat_r);
          case (edge_beat_e'(edge_beat_r))
            EDGE_V_PU: edge_data.payload = EDGE_PAYLOAD_W'(v_pu_r);
            EDGE_V_MV: edge_data.payload = EDGE_PAYLOAD_W'(pass_v_mv);
            EDGE_H_PU: edge_data.payload = EDGE_PAYLOAD_W'(h_pu_r);
            default:   edge_data.payload = EDGE_PAYLOAD_W'(pass_h_mv);
          endcase
          if (edge_beat_r == 2'd3) begin
            state_nxt = M_CTU_CLOSE;
          end
        end
      end

      M_CTU_CLOSE: begin
        col_start = col_early_start;
        if (all_ready) begin
          mv_push   = 1'b1;
          edge_push = 1'b1;
          mf_push   = 1'b1;
          mv_data   = '{kind: K_CTU_END, payload: '0};
          edge_data = '{kind: K_CTU_END, beat_kind: EDGE_V_PU, payload: '0};
          mf_data   = '{kind: K_CTU_END, payload: '0};
          state_nxt = M_IDLE;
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
      state_r     <= M_IDLE;
      setup_r     <= '0;
      edge_beat_r <= '0;
      inter_map_r <= '0;
      pu_src_r    <= SRC_NONE;
      col_valid_r <= 1'b0;
      wr_active_r <= 1'b0;
      fwd_valid_r <= 1'b0;
      col_early_r <= 1'b0;
    end else begin
      // a missing collocated picture gives no temporal candidates
      if (state_r == M_IDLE && head_valid && head.kind == K_CTU && head_pop) begin
        col_valid_r <= col_needed;
      end
      state_r  <= state_nxt;
      pu_src_r <= pu_rd_src;
      if (state_r == M_SETUP) begin
        setup_r <= setup_r + 1'b1;
      end else begin
        setup_r <= '0;
      end
      if (state_r == M_EDGES && edge_in_ready) begin
        edge_beat_r <= edge_beat_r + 1'b1;
      end
      if (state_r == M_IDLE && head_valid && head.kind == K_CTU && head_pop) begin
        inter_map_r <= '0;
      end else if (wr_active_r) begin
        inter_map_r[{write_r_r, write_k_r}] <= 1'b1;
      end
      if (state_r == M_IDLE && head_valid && head.kind == K_CTU && head_pop) begin
        fwd_valid_r <= 1'b0;
      end else if (wr_start) begin
        fwd_valid_r <= 1'b1;
      end
      if (wr_start) begin
        wr_active_r <= 1'b1;
      end else if (wr_last) begin
        wr_active_r <= 1'b0;
      end
      if (state_r == M_IDLE && head_valid && head.kind == K_CTU && head_pop) begin
        col_early_r <= 1'b0;
      end else if (col_start && state_r != M_IDLE) begin
        col_early_r <= 1'b1;
      end
    end
  end

  // parameter capture and per-slice reference tables
  always_ff @(posedge i_clk) begin
    if (head_pop && head.kind == K_PIC && state_r == M_IDLE && 32'(head_beat.index) < PIC_PARAM_BEATS) begin
      pic_bits_r[PARAM_W * head_beat.index +: PARAM_W] <= head_beat.word;
    end
    if (head_pop && head.kind == K_SLICE && state_r == M_IDLE && 32'(head_beat.index) < SLICE_PARAM_BEATS) begin
      slice_bits_r[PARAM_W * head_beat.index +: PARAM_W] <= head_beat.word;
    end
    if (state_r == M_SETUP) begin
      refs_r[setup_r[4]][setup_r[3:0]].pic       <= setup_entry;
      refs_r[setup_r[4]][setup_r[3:0]].long_term <= setup_pic.long_term;
      refs_r[setup_r[4]][setup_r[3:0]].poc_diff  <= setup_diff > 32'sd127 ? 8'sd127
                                                  : setup_diff < -32'sd128 ? -8'sd128 : 8'(setup_diff);
      if (setup_r == '0) begin
        no_backward_r <= 1'b1;
      end
      if (5'(setup_r[3:0]) < setup_count && setup_diff < 0 && (setup_r[4] == 1'b0 || slice.slice_type == SLICE_B)) begin
        no_backward_r <= 1'b0;
      end
    end
  end

  // CTU state
  always_ff @(posedge i_clk) begin
    if (state_r == M_IDLE && head_valid && head.kind == K_CTU && head_pop) begin
      ctu_r  <= head_info;
      v_pu_r <= '0;
      h_pu_r <= '0;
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
    // the derivation keeps its motion until the next PU starts, which is never before the writer starts
    if (wr_start) begin
      write_motion_r <= pu_motion;
      write_r_r      <= write_r_first;
      write_k_r      <= write_k_first;
      wr_r_first_r   <= write_r_first;
      wr_r_last_r    <= write_r_last;
      wr_k_first_r   <= write_k_first;
      wr_k_last_r    <= write_k_last;
    end else if (wr_active_r) begin
      if (write_k_r == wr_k_last_r) begin
        write_k_r <= wr_k_first_r;
        write_r_r <= write_r_r + 1'b1;
      end else begin
        write_k_r <= write_k_r + 1'b1;
      end
    end
    pu_rd_addr_r <= pu_rd_addr[7:0];
    if (pass_corner_en) begin
      corner_r <= pass_corner;
    end
  end

  // errors: a bus error on the collocated motion read
  logic       err_valid_r;
  err_event_t err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= col_bus_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_bus_error) begin
      err_r            <= '0;
      err_r.err_class  <= ERR_BUS;
      err_r.job        <= pic.job;
      // an early prefetch belongs to the CTB whose K_CTU waits at the head
      err_r.slice_addr <= col_early_r ? head_info.slice_addr_rs : ctu_r.slice_addr_rs;
      err_r.ctb_addr   <= col_early_r ? head_info.addr_rs : ctu_r.addr_rs;
    end
  end

  // the small build's line and column use fewer address bits
  logic unused_bits;
  assign unused_bits = ^{pu_rd_addr};

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

`ifndef SYNTHESIS
  property p_in_bound;
    @(posedge i_clk) disable iff (!i_rst_n) in_count <= ($clog2(IN_DEPTH+1))'(IN_DEPTH);
  endproperty
  assert property (p_in_bound);

  property p_pu_one;
    @(posedge i_clk) disable iff (!i_rst_n) pu_start |-> !pu_busy;
  endproperty
  assert property (p_pu_one);

  property p_write_inside;
    @(posedge i_clk) disable iff (!i_rst_n) store_wr_en |-> (write_r_r <= wr_r_last_r && write_k_r <= wr_k_last_r);
  endproperty
  assert property (p_write_inside);

  // a PU's motion is in the store before the end-of-CTB pass or an abort
  property p_writer_done;
    @(posedge i_clk) disable iff (!i_rst_n) (pass_start || state_r == M_ABORT) |-> !wr_active_r;
  endproperty
  assert property (p_writer_done);

  property p_writer_one;
    @(posedge i_clk) disable iff (!i_rst_n) wr_start |-> wr_free;
  endproperty
  assert property (p_writer_one);

  property p_col_before_pu;
    @(posedge i_clk) disable iff (!i_rst_n) pu_start |-> col_idle;
  endproperty
  assert property (p_col_before_pu);
`endif

endmodule
