module m35_view
  import nv_pkg::*;
  import nv_ctu_pkg::*;
#(
  parameter bit NORMALIZE_INPUT = 1'b0
) (
  input  tree_state_t        i_state,
  input  tu_cfg_t            i_cfg,
  input  logic [3:0]         i_rsp_value,
  input  logic [2:0]         i_rsp_count,
  input  logic               i_cu_ready,
  input  logic               i_pred_ready,
  input  logic               i_lf_ready,
  input  logic               i_tu_ready,
  input  logic               i_tu_empty,
  input  logic               i_resid_busy,
  output tree_state_t        o_state,
  output logic               o_cu_push,
  output cu_rec_t            o_cu,
  output logic               o_pred_push,
  output pred_rec_t          o_pred,
  output logic               o_lf_push,
  output lf_rec_t            o_lf,
  output logic               o_tu_push,
  output tu_rec_t            o_tu,
  output logic               o_stall
);

  // merge is compared only outside T_MERGE_FLAG (also as the phase a residual wait returns to), where the state
  // is entered with any value and overwritten
  function automatic logic merge_free(input tree_state_t value);
    return value.phase == T_MERGE_FLAG || (value.phase == T_RESID_WAIT && value.wait_ret == T_MERGE_FLAG);
  endfunction

  tree_state_t state;
  tree_state_t next_state;

  always_comb begin
    state = i_state;
    if (NORMALIZE_INPUT && merge_free(i_state)) begin
      state.merge = 1'b0;
    end
    o_state = next_state;
    if (merge_free(next_state)) begin
      o_state.merge = 1'b0;
    end
  end

  nv_ctu_step_tu u_step (
    .i_state(state),
    .i_cfg(i_cfg),
    .i_rsp_value(i_rsp_value),
    .i_rsp_count(i_rsp_count),
    .i_cu_ready(i_cu_ready),
    .i_pred_ready(i_pred_ready),
    .i_lf_ready(i_lf_ready),
    .i_tu_ready(i_tu_ready),
    .i_tu_empty(i_tu_empty),
    .i_resid_busy(i_resid_busy),
    .o_state(next_state),
    .o_cu_push(o_cu_push),
    .o_cu(o_cu),
    .o_pred_push(o_pred_push),
    .o_pred(o_pred),
    .o_lf_push(o_lf_push),
    .o_lf(o_lf),
    .o_tu_push(o_tu_push),
    .o_tu(o_tu),
    .o_stall(o_stall)
  );

endmodule
