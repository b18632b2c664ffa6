module nv_ctu_tree
  import nv_pkg::*;
  import nv_ctu_pkg::*;
(
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic         i_start,
  input  logic         i_abort,
  input  tree_cfg_t    i_cfg,
  input  nb_cfg_t      i_nb,
  output bin_req_t     o_bin_req,
  input  logic         i_rsp_ack,
  input  logic         i_rsp_error,
  input  logic [3:0]   i_rsp_value,
  input  logic [2:0]   i_rsp_count,
  input  logic         i_cu_ready,
  input  logic         i_pred_ready,
  input  logic         i_lf_ready,
  input  logic         i_tu_ready,
  input  logic         i_tu_empty,
  input  logic         i_resid_busy,
  output logic         o_cu_push,
  output cu_rec_t      o_cu,
  output logic         o_pred_push,
  output pred_rec_t    o_pred,
  output logic         o_lf_push,
  output lf_rec_t      o_lf,
  output logic         o_tu_push,
  output tu_rec_t      o_tu,
  input  logic         i_ts_enabled,
  output logic         o_first_valid,
  output bin_req_t     o_first_req,
  output logic         o_stall,
  output logic         o_idle,
  output logic         o_done,
  output logic         o_error,
  output err_class_e   o_err_class,
  output syntax_elem_e o_err_elem,
  output logic [2:0]   o_err_back,
  output sao_param_t   o_sao,
  output logic [LINE_DEPTH_W-1:0] o_depth_skip
);

  tree_state_t state_r;
  tree_state_t state_nxt;
  tree_state_t next_if_zero;
  tree_state_t next_if_one;
  tree_state_t advance_zero;
  tree_state_t advance_one;
  logic [3:0]  value_zero;
  logic [3:0]  value_one;
  logic        bin_one;

  logic        cu_push [2];
  cu_rec_t     cu_rec [2];
  logic        pred_push [2];
  pred_rec_t   pred_rec [2];
  logic        lf_push [2];
  lf_rec_t     lf_rec [2];
  logic        tu_push [2];
  tu_rec_t     tu_rec [2];
  logic        stall [2];

  // both outcomes of the bin in flight are computed, the returned bin picks one. While the tree waits for
  // nv_resid, the copies stand for busy and idle instead, so its late busy only drives the final select.
  assign value_zero = {i_rsp_value[3:1], 1'b0};
  assign value_one = {i_rsp_value[3:1], 1'b1};

  nv_ctu_tree_step u_step_zero (
    .i_state(state_r),
    .i_cfg(i_cfg),
    .i_nb(i_nb),
    .i_start(i_start),
    .i_rsp_ack(i_rsp_ack),
    .i_rsp_error(i_rsp_error),
    .i_rsp_value(value_zero),
    .i_rsp_count(i_rsp_count),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .i_tu_empty(i_tu_empty),
    .i_resid_busy(1'b1),
    .o_state(next_if_zero),
    .o_advance(advance_zero),
    .o_cu_push(cu_push[0]),
    .o_cu(cu_rec[0]),
    .o_pred_push(pred_push[0]),
    .o_pred(pred_rec[0]),
    .o_lf_push(lf_push[0]),
    .o_lf(lf_rec[0]),
    .o_tu_push(tu_push[0]),
    .o_tu(tu_rec[0]),
    .o_stall(stall[0])
  );

  nv_ctu_tree_step u_step_one (
    .i_state(state_r),
    .i_cfg(i_cfg),
    .i_nb(i_nb),
    .i_start(i_start),
    .i_rsp_ack(i_rsp_ack),
    .i_rsp_error(i_rsp_error),
    .i_rsp_value(value_one),
    .i_rsp_count(i_rsp_count),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .i_tu_empty(i_tu_empty),
    .i_resid_busy(1'b0),
    .o_state(next_if_one),
    .o_advance(advance_one),
    .o_cu_push(cu_push[1]),
    .o_cu(cu_rec[1]),
    .o_pred_push(pred_push[1]),
    .o_pred(pred_rec[1]),
    .o_lf_push(lf_push[1]),
    .o_lf(lf_rec[1]),
    .o_tu_push(tu_push[1]),
    .o_tu(tu_rec[1]),
    .o_stall(stall[1])
  );

  assign bin_one = state_r.phase == T_RESID_WAIT ? !i_resid_busy : i_rsp_value[0];

  // a step that lands on a decision without bins (tree node, next node, CU start) takes that decision too,
  // and a bin step also takes a record phase behind it, so neither costs a cycle of its own. The second step
  // starts from the state after an acknowledged bin without error; the acknowledge and the error select at
  // the end, and the records of the second step are selected with the bin.
  tree_state_t after_zero;
  tree_state_t after_one;
  logic        skip_zero;
  logic        skip_one;
  logic [3:0]  after_pushes [2];
  cu_rec_t     after_cu [2];
  pred_rec_t   after_pred [2];
  lf_rec_t     after_lf [2];
  tu_rec_t     after_tu [2];
  logic        after_stall [2];
  logic [3:0]  first_pushes [2];
  logic        advancing;

  assign advancing = !(state_r.req.valid && (!i_rsp_ack || i_rsp_error));

  function automatic logic decision(input tree_phase_e phase);
    return phase inside {T_SAO_COMP, T_CQT_NODE, T_CQT_NEXT, T_CU_START, T_MVD_COMP, T_TT_NODE, T_TT_NEXT};
  endfunction

  function automatic logic record_phase(input tree_phase_e phase);
    return phase inside {T_SAO_EMIT, T_CU_EMIT, T_PU_EMIT, T_TU_Y, T_TU_CB, T_TU_CR, T_CU_END};
  endfunction

  assign first_pushes[0] = {cu_push[0], pred_push[0], lf_push[0], tu_push[0]};
  assign first_pushes[1] = {cu_push[1], pred_push[1], lf_push[1], tu_push[1]};
  // the second step emits records only after a step that emits none
  logic first_quiet;

  assign first_quiet = !record_phase(state_r.phase) && state_r.phase != T_PCM_EMIT;
  assign skip_zero   = decision(advance_zero.phase) || (record_phase(advance_zero.phase) && first_quiet);
  assign skip_one    = decision(advance_one.phase) || (record_phase(advance_one.phase) && first_quiet);

  nv_ctu_tree_step u_after_zero (
    .i_state(advance_zero),
    .i_cfg(i_cfg),
    .i_nb(i_nb),
    .i_start(1'b0),
    .i_rsp_ack(1'b0),
    .i_rsp_error(1'b0),
    .i_rsp_value(4'd0),
    .i_rsp_count(3'd1),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .i_tu_empty(i_tu_empty),
    .i_resid_busy(1'b1),
    .o_state(after_zero),
    .o_advance(),
    .o_cu_push(after_pushes[0][3]),
    .o_cu(after_cu[0]),
    .o_pred_push(after_pushes[0][2]),
    .o_pred(after_pred[0]),
    .o_lf_push(after_pushes[0][1]),
    .o_lf(after_lf[0]),
    .o_tu_push(after_pushes[0][0]),
    .o_tu(after_tu[0]),
    .o_stall(after_stall[0])
  );

  nv_ctu_tree_step u_after_one (
    .i_state(advance_one),
    .i_cfg(i_cfg),
    .i_nb(i_nb),
    .i_start(1'b0),
    .i_rsp_ack(1'b0),
    .i_rsp_error(1'b0),
    .i_rsp_value(4'd0),
    .i_rsp_count(3'd1),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .i_tu_empty(i_tu_empty),
    .i_resid_busy(1'b1),
    .o_state(after_one),
    .o_advance(),
    .o_cu_push(after_pushes[1][3]),
    .o_cu(after_cu[1]),
    .o_pred_push(after_pushes[1][2]),
    .o_pred(after_pred[1]),
    .o_lf_push(after_pushes[1][1]),
    .o_lf(after_lf[1]),
    .o_tu_push(after_pushes[1][0]),
    .o_tu(after_tu[1]),
    .o_stall(after_stall[1])
  );

  // while nv_resid parses, the phases behind the wait that need no bin are taken one a cycle, so the request
  // after the wait is ready when busy falls. The walk starts from registers and stands in for the busy copy.
  tree_state_t walk_in;
  tree_state_t walk_out;
  tree_state_t walk_state;
  logic        walk;
  logic [3:0]  walk_pushes;
  cu_rec_t     walk_cu;
  pred_rec_t   walk_pred;
  lf_rec_t     walk_lf;
  tu_rec_t     walk_tu;

  always_comb begin
    walk_in = state_r;
    walk_in.phase = state_r.wait_ret;
    walk_in.req = '0;
  end

  assign walk = state_r.phase == T_RESID_WAIT && (decision(state_r.wait_ret) || record_phase(state_r.wait_ret));

  nv_ctu_tree_step u_walk (
    .i_state(walk_in),
    .i_cfg(i_cfg),
    .i_nb(i_nb),
    .i_start(1'b0),
    .i_rsp_ack(1'b0),
    .i_rsp_error(1'b0),
    .i_rsp_value(4'd0),
    .i_rsp_count(3'd1),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .i_tu_empty(i_tu_empty),
    .i_resid_busy(1'b1),
    .o_state(walk_out),
    .o_advance(),
    .o_cu_push(walk_pushes[3]),
    .o_cu(walk_cu),
    .o_pred_push(walk_pushes[2]),
    .o_pred(walk_pred),
    .o_lf_push(walk_pushes[1]),
    .o_lf(walk_lf),
    .o_tu_push(walk_pushes[0]),
    .o_tu(walk_tu),
    .o_stall()
  );

  always_comb begin
    walk_state = walk_out;
    if (walk_out.phase != T_RESID_WAIT) begin
      walk_state.wait_ret = walk_out.phase;
      walk_state.phase = T_RESID_WAIT;
    end
    walk_state.req = '0;
  end

  // the busy copy, or the walk in its place
  tree_state_t zero_after;
  logic        zero_late;
  logic [3:0]  zero_pushes;
  cu_rec_t     zero_cu;
  pred_rec_t   zero_pred;
  lf_rec_t     zero_lf;
  tu_rec_t     zero_tu;
  logic        zero_stall;

  assign zero_after  = walk ? walk_state : after_zero;
  assign zero_late   = walk || (skip_zero && advancing);
  assign zero_pushes = walk ? walk_pushes : after_pushes[0];
  assign zero_cu     = walk ? walk_cu : after_cu[0];
  assign zero_pred   = walk ? walk_pred : after_pred[0];
  assign zero_lf     = walk ? walk_lf : after_lf[0];
  assign zero_tu     = walk ? walk_tu : after_tu[0];
  // nv_resid holds the bin interface during the walk, so a walk that waits for room holds no bin
  assign zero_stall  = walk ? 1'b0 : after_stall[0];

  always_comb begin
    if (bin_one) begin
      state_nxt = skip_one && advancing ? after_one : next_if_one;
    end else begin
      state_nxt = zero_late ? zero_after : next_if_zero;
    end
    if (i_abort) begin
      state_nxt.phase = T_IDLE;
      state_nxt.req = '0;
    end
  end

  // the first step's records never depend on the bin, so either copy serves; a second step's records do
  logic [3:0] pushes;
  logic       late;
  logic       late_stall;

  assign late       = bin_one ? (advancing && skip_one) : zero_late;
  assign pushes     = first_pushes[0] | (late ? (bin_one ? after_pushes[1] : zero_pushes) : '0);
  assign late_stall = late && (bin_one ? after_stall[1] : zero_stall);

  assign o_cu_push = pushes[3] && !i_abort;
  assign o_cu = first_pushes[0][3] ? cu_rec[0] : (bin_one ? after_cu[1] : zero_cu);
  assign o_pred_push = pushes[2] && !i_abort;
  assign o_pred = first_pushes[0][2] ? pred_rec[0] : (bin_one ? after_pred[1] : zero_pred);
  assign o_lf_push = pushes[1] && !i_abort;
  assign o_lf = first_pushes[0][1] ? lf_rec[0] : (bin_one ? after_lf[1] : zero_lf);
  assign o_tu_push = pushes[0] && !i_abort;
  assign o_tu = first_pushes[0][0] ? tu_rec[0] : (bin_one ? after_tu[1] : zero_tu);
  assign o_stall = stall[0] || late_stall;

  // a pushed header that needs residual bins, with the first request of its block formed before the bin selects
  function automatic int unsigned cmd_lsb(input int which);
    tu_cmd_t probe;
    probe = '0;
    unique case (which)
      0: probe.cbf = 1'b1;
      1: probe.pcm = 1'b1;
      2: probe.transquant_bypass = 1'b1;
      3: probe.log2_size = 3'd1;
      default: probe.comp = comp_e'(2'd1);
    endcase
    for (int i = 0; i < $bits(tu_cmd_t); i++) begin
      if (probe[i]) begin
        return $bits(tu_header_t) - $bits(tu_cmd_t) + i;
      end
    end
    return 0;
  endfunction

  localparam int unsigned CBF_BIT  = cmd_lsb(0);
  localparam int unsigned PCM_BIT  = cmd_lsb(1);
  localparam int unsigned TQB_BIT  = cmd_lsb(2);
  localparam int unsigned LOG2_LSB = cmd_lsb(3);
  localparam int unsigned COMP_LSB = cmd_lsb(4);

  // only a header pushed outside the residual wait is announced, so the returned bin selects and nv_resid's busy
  // stays off this path; behind a wait nv_resid is still parsing and takes the header later anyway
  tu_rec_t  first_rec [3];
  bin_req_t first_cand [3];
  logic     first_push [3];

  assign first_rec[0]  = tu_rec[0];
  assign first_rec[1]  = after_tu[1];
  assign first_rec[2]  = after_tu[0];
  assign first_push[0] = first_pushes[0][0];
  assign first_push[1] = advancing && skip_one && after_pushes[1][0];
  assign first_push[2] = advancing && skip_zero && after_pushes[0][0];

  logic [2:0] first_coded;

  for (genvar c = 0; c < 3; c++) begin : g_first
    assign first_cand[c] = resid_first_req(first_rec[c].payload[LOG2_LSB +: 3],
                                           first_rec[c].payload[COMP_LSB +: 2] != 2'(COMP_Y),
                                           first_rec[c].payload[TQB_BIT], i_ts_enabled);
    assign first_coded[c] = first_push[c] && first_rec[c].kind == K_DATA && first_rec[c].beat_kind == TU_HEADER &&
                            first_rec[c].payload[CBF_BIT] && !first_rec[c].payload[PCM_BIT];
  end

  assign o_first_valid = state_r.phase != T_RESID_WAIT && !i_abort &&
                         (first_coded[0] || (i_rsp_value[0] ? first_coded[1] : first_coded[2]));
  assign o_first_req   = first_push[0] ? first_cand[0] : (i_rsp_value[0] ? first_cand[1] : first_cand[2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_bin_req = state_r.req;
  assign o_idle = state_r.phase inside {T_IDLE, T_DONE, T_ERROR};
  assign o_done = state_r.phase == T_DONE;
  assign o_error = state_r.phase == T_ERROR;
  assign o_err_class = state_r.err_class;
  assign o_err_elem = state_r.err_elem;
  assign o_err_back = state_r.err_back;
  assign o_sao = state_r.sao;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      o_depth_skip[3 * i +: 3] = {state_r.col_skip[i], state_r.col_depth[i]};
    end
  end

`ifndef SYNTHESIS
  // the intra modes read the prediction blocks' place from the state, set for this CU in T_PREV_INTRA
  property p_intra_blocks_set;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r.phase inside {T_MPM_IDX, T_REM_HI, T_REM_LO} |->
        state_r.pb_row_index[0] == state_r.y[5:2] && state_r.pb_col_index[0] == state_r.x[5:2]
        && state_r.pb_top_edge[0] == (state_r.y == '0) && state_r.pb_left_edge[0] == (state_r.x == '0);
  endproperty
  assert property (p_intra_blocks_set);

  property p_req_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_bin_req.valid && !i_rsp_ack) |=> $stable(o_bin_req);
  endproperty
  assert property (p_req_held);

  property p_no_req_while_busy;
    @(posedge i_clk) disable iff (!i_rst_n) o_bin_req.valid |-> !i_resid_busy;
  endproperty
  assert property (p_no_req_while_busy);

  // a stream takes one record a cycle
  property p_one_push_per_stream;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(skip_zero && (first_pushes[0] & after_pushes[0]) != '0) && !(skip_one && (first_pushes[1] & after_pushes[1]) != '0);
  endproperty
  assert property (p_one_push_per_stream);

  property p_first_with_header;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_first_valid |-> (o_tu_push && o_tu.beat_kind == TU_HEADER && o_tu.payload[CBF_BIT]);
  endproperty
  assert property (p_first_with_header);

  property p_pushes_bin_free;
    @(posedge i_clk) disable iff (!i_rst_n)
      (cu_push[0] == cu_push[1]) && (pred_push[0] == pred_push[1]) &&
      (lf_push[0] == lf_push[1]) && (tu_push[0] == tu_push[1]);
  endproperty
  assert property (p_pushes_bin_free);
`endif

endmodule
