module nv_mvd_pu
  import nv_pkg::*;
  import nv_mvd_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_start,
  input  pu_job_t                      i_job,
  output logic                         o_busy,
  // picture and slice
  input  logic [X_W-1:0]               i_width,
  input  logic [Y_W-1:0]               i_height,
  input  logic [2:0]                   i_log2_ctb,
  input  logic [2:0]                   i_log2_merge_level,
  input  slice_type_e                  i_slice_type,
  input  logic [2:0]                   i_max_merge_cand,
  input  logic [4:0]                   i_num_ref_l0,
  input  logic [4:0]                   i_num_ref_l1,
  input  logic                         i_tmvp,
  input  logic                         i_col_from_l0,
  input  logic                         i_no_backward,
  input  ref_info_t [1:0][MAX_REFS-1:0] i_refs,
  // CTU neighbourhood
  input  logic                         i_avail_left,
  input  logic                         i_avail_up,
  input  logic                         i_avail_up_left,
  input  logic                         i_avail_up_right,
  input  logic [UNITS*UNITS-1:0]       i_decoded,
  // neighbour reads, data one cycle after the request
  output nbr_src_e                     o_rd_src,
  output logic [9:0]                   o_rd_addr,
  input  motion_t                      i_rd_motion,
  input  mf_entry_t                    i_rd_col,
  // result
  output logic                         o_done,
  output motion_t                      o_motion,
  output mv_pu_t                       o_pu
);

  typedef enum logic [2:0] {
    P_IDLE,
    P_READ,
    P_SEARCH,
    P_SCALE,
    P_LIST,
    P_COMB,
    P_OUT
  } pu_state_e;

  typedef struct packed {
    logic                 pred_l0;
    logic                 pred_l1;
    logic [REF_IDX_W-1:0] ref_idx_l0;
    logic [REF_IDX_W-1:0] ref_idx_l1;
    mv_t                  mv_l0;
    mv_t                  mv_l1;
  } cand_t;

  pu_state_e state_r;
  pu_state_e state_nxt;
  logic [2:0] step_r;
  logic [2:0] step_nxt;
  pu_job_t    job_r;

  // effective prediction block: the whole CU when the merge list is shared
  logic              merge;
  logic              shared;
  logic signed [8:0] pb_x;
  logic signed [8:0] pb_y;
  logic signed [8:0] pb_w;
  logic signed [8:0] pb_h;
  logic [1:0]        pb_part_idx;
  logic [6:0]        ctb_size;
  logic signed [8:0] ctb_limit;
  logic [X_W-1:0]    ctb_x0;
  logic [Y_W-1:0]    ctb_y0;

  assign merge    = job_r.cu.merge_flag;
  assign shared   = merge && i_log2_merge_level > 3'd2 && job_r.cu.log2_cb == 3'd3;
  assign pb_x     = shared ? 9'(job_r.cu.cu_x) : 9'(job_r.cu.pu_x);
  assign pb_y     = shared ? 9'(job_r.cu.cu_y) : 9'(job_r.cu.pu_y);
  assign pb_w     = shared ? 9'(7'd1 << job_r.cu.log2_cb) : 9'(job_r.cu.pu_w);
  assign pb_h     = shared ? 9'(7'd1 << job_r.cu.log2_cb) : 9'(job_r.cu.pu_h);
  assign pb_part_idx = shared ? 2'd0 : job_r.cu.part_idx;
  assign ctb_size = 7'd1 << i_log2_ctb;
  assign ctb_limit = $signed({2'b00, ctb_size});
  assign ctb_x0   = X_W'(job_r.ctb_x) << i_log2_ctb;
  assign ctb_y0   = Y_W'(job_r.ctb_y) << i_log2_ctb;

  // neighbour positions in the CTB
  logic signed [8:0] nb_x [8];
  logic signed [8:0] nb_y [8];

  always_comb begin
    nb_x[NB_A1] = pb_x - 9'sd1;        nb_y[NB_A1] = pb_y + pb_h - 9'sd1;
    nb_x[NB_B1] = pb_x + pb_w - 9'sd1; nb_y[NB_B1] = pb_y - 9'sd1;
    nb_x[NB_B0] = pb_x + pb_w;         nb_y[NB_B0] = pb_y - 9'sd1;
    nb_x[NB_A0] = pb_x - 9'sd1;        nb_y[NB_A0] = pb_y + pb_h;
    nb_x[NB_B2] = pb_x - 9'sd1;        nb_y[NB_B2] = pb_y - 9'sd1;
    nb_x[NB_COL_BR] = pb_x + pb_w;     nb_y[NB_COL_BR] = pb_y + pb_h;
    nb_x[NB_COL_CT] = pb_x + (pb_w >>> 1);
    nb_y[NB_COL_CT] = pb_y + (pb_h >>> 1);
    nb_x[7] = '0;
    nb_y[7] = '0;
  end

  // source and address of one neighbour
  logic [2:0]        read_index;
  logic signed [8:0] read_x;
  logic signed [8:0] read_y;
  logic [X_W:0]      abs_x;
  logic [Y_W:0]      abs_y;
  nbr_src_e          read_src;
  logic [9:0]        read_addr;
  logic [X_W-4:0]    col_x16;
  logic [X_W-4:0]    col_x16_base;
  logic [1:0]        col_beat;
  logic [1:0]        col_row;

  assign read_index = step_r;
  assign read_x     = nb_x[read_index];
  assign read_y     = nb_y[read_index];
  assign abs_x      = (X_W + 1)'($signed({1'b0, ctb_x0}) + (X_W + 1)'(read_x));
  assign abs_y      = (Y_W + 1)'($signed({1'b0, ctb_y0}) + (Y_W + 1)'(read_y));
  assign col_x16      = (X_W - 3)'(abs_x >> 4);
  assign col_x16_base = (X_W - 3)'(ctb_x0 >> 4);
  assign col_beat     = 2'((col_x16 >> 1) - (col_x16_base >> 1));
  assign col_row      = 2'(read_y >>> 4);

  always_comb begin
    read_src  = SRC_NONE;
    read_addr = '0;
    if (read_index >= 3'(NB_COL_BR)) begin
      // the bottom-right position must stay in this CTB row and in the picture
      if (read_y < ctb_limit && abs_x < (X_W + 1)'(i_width) && abs_y < (Y_W + 1)'(i_height) && i_tmvp
          && i_slice_type != SLICE_I) begin
        read_src  = SRC_COL;
        read_addr = {5'd0, col_row, col_beat, col_x16[0]};
      end
    end else if (abs_x >= (X_W + 1)'(i_width) || abs_y >= (Y_W + 1)'(i_height)) begin
      read_src = SRC_NONE;
    end else if (read_y < 0) begin
      if (read_x < 0) begin
        read_src = i_avail_up_left ? SRC_CORNER : SRC_NONE;
      end else if (read_x < ctb_limit) begin
        read_src = i_avail_up ? SRC_LINE : SRC_NONE;
      end else begin
        read_src = i_avail_up_right ? SRC_LINE : SRC_NONE;
      end
      read_addr = 10'(abs_x >> 2);
    end else if (read_x < 0) begin
      if (read_y < ctb_limit && i_avail_left) begin
        read_src = SRC_COLUMN;
      end
      read_addr = 10'(abs_y >> 2);
    end else if (read_x < ctb_limit && read_y < ctb_limit) begin
      read_addr = 10'({read_y[5:2], read_x[5:2]});
      if (i_decoded[read_addr[UNIT_IDX_W-1:0]]) begin
        read_src = SRC_STORE;
      end
    end
  end

  // the last step only waits for the data of the one before
  assign o_rd_src  = state_r == P_READ && step_r != 3'(NUM_NBR) ? read_src : SRC_NONE;
  assign o_rd_addr = read_addr;

  // captured neighbours
  nbr_src_e  pending_src_r;
  logic [2:0] pending_index_r;
  logic      pending_r;
  motion_t   nb_r [5];
  logic      nb_avail_r [5];
  mf_entry_t col_r [2];
  logic      col_avail_r [2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      for (int n = 0; n < 5; n++) begin
        nb_avail_r[n] <= 1'b0;
      end
      col_avail_r[0] <= 1'b0;
      col_avail_r[1] <= 1'b0;
    end else begin
      pending_r <= state_r == P_READ && step_r != 3'(NUM_NBR);
      if (pending_r) begin
        if (pending_index_r < 3'd5) begin
          nb_avail_r[pending_index_r] <= pending_src_r != SRC_NONE && is_inter(i_rd_motion);
        end else begin
          col_avail_r[pending_index_r == 3'd6] <= pending_src_r == SRC_COL && (i_rd_col.pred_l0 || i_rd_col.pred_l1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pending_src_r   <= o_rd_src;
    pending_index_r <= read_index;
    if (pending_r) begin
      if (pending_index_r < 3'd5) begin
        nb_r[pending_index_r] <= i_rd_motion;
      end else begin
        col_r[pending_index_r == 3'd6] <= i_rd_col;
      end
    end
  end

  // helpers take whole records and read some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_motion(input motion_t a, input motion_t b);
    return a.pred_l0 == b.pred_l0 && a.pred_l1 == b.pred_l1 && a.ref_idx_l0 == b.ref_idx_l0 &&
           a.ref_idx_l1 == b.ref_idx_l1 && a.mv_l0 == b.mv_l0 && a.mv_l1 == b.mv_l1;
  endfunction

  function automatic cand_t from_motion(input motion_t m);
    cand_t c;
    c.pred_l0    = m.pred_l0;
    c.pred_l1    = m.pred_l1;
    c.ref_idx_l0 = m.ref_idx_l0;
    c.ref_idx_l1 = m.ref_idx_l1;
    c.mv_l0      = m.mv_l0;
    c.mv_l1      = m.mv_l1;
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // search results, computed from the captured neighbours
  mvc_t [1:0] sa_nxt;
  mvc_t [1:0] sb_nxt;
  mvc_t [1:0] sb2_nxt;
  logic [1:0] scaled_flag_nxt;
  mvc_t [1:0] col_nxt;
  logic       sp_avail_nxt [5];

  nv_mvd_search u_search (
    .i_merge(merge),
    .i_ref_idx_l0(job_r.cu.ref_idx_l0),
    .i_ref_idx_l1(job_r.cu.ref_idx_l1),
    .i_refs(i_refs),
    .i_nb({nb_r[4], nb_r[3], nb_r[2], nb_r[1], nb_r[0]}),
    .i_nb_avail({nb_avail_r[4], nb_avail_r[3], nb_avail_r[2], nb_avail_r[1], nb_avail_r[0]}),
    .i_col({col_r[1], col_r[0]}),
    .i_col_avail({col_avail_r[1], col_avail_r[0]}),
    .i_no_backward(i_no_backward),
    .i_col_from_l0(i_col_from_l0),
    .o_sa(sa_nxt),
    .o_sb(sb_nxt),
    .o_sb2(sb2_nxt),
    .o_scaled_flag(scaled_flag_nxt),
    .o_col(col_nxt)
  );

  // merge spatial candidates with their pruning
  function automatic logic in_merge_region(input logic signed [8:0] x, input logic signed [8:0] y,
                                           input logic signed [8:0] px, input logic signed [8:0] py,
                                           input logic [2:0] level);
    return (x >>> level) == (px >>> level) && (y >>> level) == (py >>> level);
  endfunction

  // pruning compares with a neighbour's availability before its own pruning, as 8.5.3.2.3 specifies
  logic sp_base [5];

  always_comb begin
    logic vertical_pair;
    logic horizontal_pair;
    vertical_pair   = job_r.cu.part_mode inside {PART_NX2N, PART_NLX2N, PART_NRX2N};
    horizontal_pair = job_r.cu.part_mode inside {PART_2NXN, PART_2NXNU, PART_2NXND};
    for (int n = 0; n < 5; n++) begin
      sp_base[n] = nb_avail_r[n] && !in_merge_region(nb_x[n], nb_y[n], pb_x, pb_y, i_log2_merge_level);
    end
    if (vertical_pair && pb_part_idx == 2'd1) begin
      sp_base[NB_A1] = 1'b0;
    end
    if (horizontal_pair && pb_part_idx == 2'd1) begin
      sp_base[NB_B1] = 1'b0;
    end
    sp_avail_nxt[NB_A1] = sp_base[NB_A1];
    sp_avail_nxt[NB_B1] = sp_base[NB_B1] && !(sp_base[NB_A1] && same_motion(nb_r[NB_A1], nb_r[NB_B1]));
    sp_avail_nxt[NB_B0] = sp_base[NB_B0] && !(sp_base[NB_B1] && same_motion(nb_r[NB_B1], nb_r[NB_B0]));
    sp_avail_nxt[NB_A0] = sp_base[NB_A0] && !(sp_base[NB_A1] && same_motion(nb_r[NB_A1], nb_r[NB_A0]));
    sp_avail_nxt[NB_B2] = sp_base[NB_B2] && !(sp_base[NB_A1] && same_motion(nb_r[NB_A1], nb_r[NB_B2]))
                          && !(sp_base[NB_B1] && same_motion(nb_r[NB_B1], nb_r[NB_B2]))
                          && !(sp_avail_nxt[NB_A0] && sp_avail_nxt[NB_A1] && sp_avail_nxt[NB_B0] && sp_avail_nxt[NB_B1]);
  end

  // registered search results
  mvc_t sa_r [2];
  mvc_t sb_r [2];
  mvc_t sb2_r [2];
  logic scaled_flag_r [2];
  mvc_t col_res_r [2];
  logic sp_avail_r [5];

  always_ff @(posedge i_clk) begin
    if (state_r == P_SEARCH) begin
      for (int lx = 0; lx < 2; lx++) begin
        sa_r[lx]          <= sa_nxt[lx];
        sb_r[lx]          <= sb_nxt[lx];
        sb2_r[lx]         <= sb2_nxt[lx];
        scaled_flag_r[lx] <= scaled_flag_nxt[lx];
        col_res_r[lx]     <= col_nxt[lx];
      end
      for (int n = 0; n < 5; n++) begin
        sp_avail_r[n] <= sp_avail_nxt[n];
      end
    end
  end

  // three scalers per list (left, above, temporal), all started in the first scale cycle
  logic              scale_valid;
  logic signed [7:0] scale_td [6];
  logic signed [7:0] scale_tb [6];
  mv_t               scale_mv_in [6];
  mv_t               scale_mv_out [6];

  always_comb begin
    scale_valid = state_r == P_SCALE && step_r == '0;
    for (int lx = 0; lx < 2; lx++) begin
      scale_td[3*lx]        = sa_r[lx].td;
      scale_tb[3*lx]        = sa_r[lx].tb;
      scale_mv_in[3*lx]     = sa_r[lx].mv;
      scale_td[3*lx + 1]    = sb2_r[lx].td;
      scale_tb[3*lx + 1]    = sb2_r[lx].tb;
      scale_mv_in[3*lx + 1] = sb2_r[lx].mv;
      scale_td[3*lx + 2]    = col_res_r[lx].td;
      scale_tb[3*lx + 2]    = col_res_r[lx].tb;
      scale_mv_in[3*lx + 2] = col_res_r[lx].mv;
    end
  end

  for (genvar n = 0; n < 6; n++) begin : g_scale
    nv_mvd_scale u_scale (
      .i_clk(i_clk),
      .i_valid(scale_valid),
      .i_td(scale_td[n]),
      .i_tb(scale_tb[n]),
      .i_mv(scale_mv_in[n]),
      .o_mv(scale_mv_out[n])
    );
  end

  mv_t mv_a_r [2];
  mv_t mv_b2_r [2];
  mv_t mv_col_r [2];

  always_ff @(posedge i_clk) begin
    if (state_r == P_SCALE && step_r == 3'd3) begin
      for (int lx = 0; lx < 2; lx++) begin
        mv_a_r[lx]   <= sa_r[lx].scale ? scale_mv_out[3*lx] : sa_r[lx].mv;
        mv_b2_r[lx]  <= sb2_r[lx].scale ? scale_mv_out[3*lx + 1] : sb2_r[lx].mv;
        mv_col_r[lx] <= col_res_r[lx].scale ? scale_mv_out[3*lx + 2] : col_res_r[lx].mv;
      end
    end
  end

  // merge list and AMVP predictors
  logic [3:0] comb_limit;
  logic       comb_more;
  cand_t      list_r [5];
  logic [2:0] count_r;
  logic [2:0] orig_count_r;
  logic [3:0] comb_r;
  cand_t      list_nxt [5];
  logic [2:0] count_nxt;
  logic [3:0] comb_nxt;
  mv_t        mvp_nxt [2];
  mv_t        mvp_r [2];
  logic       slice_b;

  assign slice_b = i_slice_type == SLICE_B;

  function automatic mv_t amvp_pick(input logic a_avail, input mv_t a_mv, input logic b_avail, input mv_t b_mv,
                                    input logic c_avail, input mv_t c_mv, input logic index);
    mv_t        list [3];
    logic [1:0] n;
    list[0] = '0;
    list[1] = '0;
    list[2] = '0;
    n = '0;
    if (a_avail) begin
      list[n] = a_mv;
      n = n + 1'b1;
    end
    if (b_avail && !(a_avail && a_mv == b_mv)) begin
      list[n] = b_mv;
      n = n + 1'b1;
    end
    if (c_avail && n < 2'd2) begin
      list[n] = c_mv;
    end
    return index ? list[1] : list[0];
  endfunction

  logic [1:0] l0_index;
  logic [1:0] l1_index;
  // a combined candidate takes list 0 of one and list 1 of the other
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t      l0_cand;
  cand_t      l1_cand;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    list_nxt  = list_r;
    count_nxt = count_r;
    comb_nxt  = comb_r;
    l0_index  = '0;
    l1_index  = '0;
    l0_cand   = '0;
    l1_cand   = '0;
    for (int lx = 0; lx < 2; lx++) begin
      logic a_avail;
      logic b_avail;
      mv_t  a_mv;
      mv_t  b_mv;
      a_avail = sa_r[lx].avail;
      a_mv    = mv_a_r[lx];
      b_avail = sb_r[lx].avail;
      b_mv    = sb_r[lx].mv;
      if (!scaled_flag_r[lx]) begin
        a_avail = sb_r[lx].avail;
        a_mv    = sb_r[lx].mv;
        b_avail = sb2_r[lx].avail;
        b_mv    = mv_b2_r[lx];
      end
      mvp_nxt[lx] = amvp_pick(a_avail, a_mv, b_avail, b_mv,
                              col_res_r[lx].avail && !(a_avail && b_avail && a_mv != b_mv) && i_tmvp,
                              mv_col_r[lx], lx == 0 ? job_r.cu.mvp_l0 : job_r.cu.mvp_l1);
    end

    if (state_r == P_LIST) begin
      count_nxt = '0;
      comb_nxt  = '0;
      for (int n = 0; n < 5; n++) begin
        if (sp_avail_r[n] && count_nxt < 3'd4) begin
          list_nxt[count_nxt] = from_motion(nb_r[n]);
          count_nxt = count_nxt + 1'b1;
        end
      end
      if (i_tmvp && (col_res_r[0].avail || (slice_b && col_res_r[1].avail)) && count_nxt < 3'd5) begin
        list_nxt[count_nxt] = '0;
        list_nxt[count_nxt].pred_l0 = col_res_r[0].avail;
        list_nxt[count_nxt].mv_l0   = col_res_r[0].avail ? mv_col_r[0] : '0;
        list_nxt[count_nxt].pred_l1 = slice_b && col_res_r[1].avail;
        list_nxt[count_nxt].mv_l1   = slice_b && col_res_r[1].avail ? mv_col_r[1] : '0;
        count_nxt = count_nxt + 1'b1;
      end
    end else if (state_r == P_COMB) begin
      case (comb_r)
        4'd0:    begin l0_index = 2'd0; l1_index = 2'd1; end
        4'd1:    begin l0_index = 2'd1; l1_index = 2'd0; end
        4'd2:    begin l0_index = 2'd0; l1_index = 2'd2; end
        4'd3:    begin l0_index = 2'd2; l1_index = 2'd0; end
        4'd4:    begin l0_index = 2'd1; l1_index = 2'd2; end
        4'd5:    begin l0_index = 2'd2; l1_index = 2'd1; end
        4'd6:    begin l0_index = 2'd0; l1_index = 2'd3; end
        4'd7:    begin l0_index = 2'd3; l1_index = 2'd0; end
        4'd8:    begin l0_index = 2'd1; l1_index = 2'd3; end
        4'd9:    begin l0_index = 2'd3; l1_index = 2'd1; end
        4'd10:   begin l0_index = 2'd2; l1_index = 2'd3; end
        default: begin l0_index = 2'd3; l1_index = 2'd2; end
      endcase
      l0_cand = list_r[3'(l0_index)];
      l1_cand = list_r[3'(l1_index)];
      if (comb_more && l0_cand.pred_l0 && l1_cand.pred_l1 &&
          (!same_pic(i_refs[0][l0_cand.ref_idx_l0].pic, i_refs[1][l1_cand.ref_idx_l1].pic) ||
           l0_cand.mv_l0 != l1_cand.mv_l1)) begin
        list_nxt[count_r] = '0;
        list_nxt[count_r].pred_l0    = 1'b1;
        list_nxt[count_r].pred_l1    = 1'b1;
        list_nxt[count_r].ref_idx_l0 = l0_cand.ref_idx_l0;
        list_nxt[count_r].mv_l0      = l0_cand.mv_l0;
        list_nxt[count_r].ref_idx_l1 = l1_cand.ref_idx_l1;
        list_nxt[count_r].mv_l1      = l1_cand.mv_l1;
        count_nxt = count_r + 1'b1;
      end
      if (comb_more) begin
        comb_nxt = comb_r + 1'b1;
      end
    end
  end

  // combined candidates are tried only when the chosen index lies beyond the original list

  always_comb begin
    case (orig_count_r)
      3'd2:    comb_limit = 4'd2;
      3'd3:    comb_limit = 4'd6;
      3'd4:    comb_limit = 4'd12;
      default: comb_limit = 4'd0;
    endcase
  end

  assign comb_more = slice_b && comb_r < comb_limit && count_r < i_max_merge_cand && count_r <= job_r.cu.merge_idx;

  always_ff @(posedge i_clk) begin
    if (state_r == P_LIST || state_r == P_COMB) begin
      list_r  <= list_nxt;
      count_r <= count_nxt;
      comb_r  <= comb_nxt;
    end
    if (state_r == P_LIST) begin
      orig_count_r <= count_nxt;
      mvp_r[0]     <= mvp_nxt[0];
      mvp_r[1]     <= mvp_nxt[1];
    end
  end

  // final motion
  motion_t motion_nxt;
  motion_t motion_r;

  cand_t      pick;
  logic [4:0] zero_index;
  logic [4:0] num_ref;

  always_comb begin
    motion_nxt = '0;
    pick       = '0;
    zero_index = '0;
    num_ref    = '0;
    if (merge) begin
      if (job_r.cu.merge_idx < count_r) begin
        pick = list_r[job_r.cu.merge_idx > 3'd4 ? 3'd4 : job_r.cu.merge_idx];
      end else begin
        zero_index = 5'(job_r.cu.merge_idx - count_r);
        num_ref    = !slice_b ? i_num_ref_l0 : (i_num_ref_l0 < i_num_ref_l1 ? i_num_ref_l0 : i_num_ref_l1);
        pick = '0;
        pick.pred_l0    = 1'b1;
        pick.pred_l1    = slice_b;
        pick.ref_idx_l0 = zero_index < num_ref ? REF_IDX_W'(zero_index) : '0;
        pick.ref_idx_l1 = slice_b && zero_index < num_ref ? REF_IDX_W'(zero_index) : '0;
      end
      // 8x4 and 4x8 blocks are never bi-predicted
      if (pick.pred_l0 && pick.pred_l1 && 8'(job_r.cu.pu_w) + 8'(job_r.cu.pu_h) == 8'd12) begin
        pick.pred_l1    = 1'b0;
        pick.ref_idx_l1 = '0;
        pick.mv_l1      = '0;
      end
      motion_nxt.pred_l0    = pick.pred_l0;
      motion_nxt.pred_l1    = pick.pred_l1;
      motion_nxt.ref_idx_l0 = pick.ref_idx_l0;
      motion_nxt.ref_idx_l1 = pick.ref_idx_l1;
      motion_nxt.mv_l0      = pick.mv_l0;
      motion_nxt.mv_l1      = pick.mv_l1;
    end else begin
      motion_nxt.pred_l0 = job_r.cu.inter_dir[0];
      motion_nxt.pred_l1 = job_r.cu.inter_dir[1];
      if (job_r.cu.inter_dir[0]) begin
        motion_nxt.ref_idx_l0 = job_r.cu.ref_idx_l0;
        motion_nxt.mv_l0.x    = mvp_r[0].x + job_r.cu.mvd_l0.x;
        motion_nxt.mv_l0.y    = mvp_r[0].y + job_r.cu.mvd_l0.y;
      end
      if (job_r.cu.inter_dir[1]) begin
        motion_nxt.ref_idx_l1 = job_r.cu.ref_idx_l1;
        motion_nxt.mv_l1.x    = mvp_r[1].x + job_r.cu.mvd_l1.x;
        motion_nxt.mv_l1.y    = mvp_r[1].y + job_r.cu.mvd_l1.y;
      end
    end
    motion_nxt.pic_l0 = motion_nxt.pred_l0 ? i_refs[0][motion_nxt.ref_idx_l0].pic : '0;
    motion_nxt.pic_l1 = motion_nxt.pred_l1 ? i_refs[1][motion_nxt.ref_idx_l1].pic : '0;
  end

  // sequencing
  always_comb begin
    state_nxt = state_r;
    step_nxt  = step_r;
    case (state_r)
      P_IDLE: begin
        if (i_start) begin
          state_nxt = P_READ;
          step_nxt  = '0;
        end
      end
      P_READ: begin
        step_nxt = step_r + 1'b1;
        if (step_r == 3'(NUM_NBR)) begin
          state_nxt = P_SEARCH;
        end
      end
      P_SEARCH: begin
        state_nxt = P_SCALE;
        step_nxt  = '0;
      end
      P_SCALE: begin
        step_nxt = step_r + 1'b1;
        if (step_r == 3'd3) begin
          state_nxt = P_LIST;
        end
      end
      P_LIST: begin
        state_nxt = P_COMB;
      end
      P_COMB: begin
        if (!merge || !comb_more) begin
          state_nxt = P_OUT;
        end
      end
      // the next PU may start as this one's result leaves
      P_OUT: begin
        state_nxt = i_start ? P_READ : P_IDLE;
        step_nxt  = '0;
      end
      default: state_nxt = P_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= P_IDLE;
      step_r  <= '0;
    end else begin
      state_r <= state_nxt;
      step_r  <= step_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == P_IDLE || state_r == P_OUT) && i_start) begin
      job_r <= i_job;
    end
    if (state_r == P_COMB) begin
      motion_r <= motion_nxt;
    end
  end

  assign o_busy   = state_r != P_IDLE && state_r != P_OUT;
  assign o_done   = state_r == P_OUT;
  assign o_motion = motion_r;

  always_comb begin
    o_pu            = '0;
    o_pu.x          = job_r.cu.pu_x;
    o_pu.y          = job_r.cu.pu_y;
    o_pu.w          = job_r.cu.pu_w;
    o_pu.h          = job_r.cu.pu_h;
    o_pu.pred_l0    = motion_r.pred_l0;
    o_pu.pred_l1    = motion_r.pred_l1;
    o_pu.ref_l0     = motion_r.pic_l0;
    o_pu.ref_l1     = motion_r.pic_l1;
    o_pu.ref_idx_l0 = motion_r.ref_idx_l0;
    o_pu.ref_idx_l1 = motion_r.ref_idx_l1;
    o_pu.mv_l0      = motion_r.mv_l0;
    o_pu.mv_l1      = motion_r.mv_l1;
    o_pu.last_in_cu = job_r.cu.last_in_cu;
  end

`ifndef SYNTHESIS
  // a PU takes 16 cycles from its start to its result, plus one per combined pair tried
  int unsigned busy_cycles;

  always @(posedge i_clk) begin
    if (state_r == P_IDLE || state_r == P_OUT) begin
      busy_cycles <= 1;
    end else begin
      busy_cycles <= busy_cycles + 1;
    end
  end

  property p_pu_cycles;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == P_OUT |-> busy_cycles <= 16 + 32'(comb_r);
  endproperty
  assert property (p_pu_cycles);

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == P_IDLE || state_r == P_OUT);
  endproperty
  assert property (p_start_idle);

  property p_merge_index;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == P_OUT && merge) |-> job_r.cu.merge_idx < i_max_merge_cand;
  endproperty
  assert property (p_merge_index);
`endif

endmodule
