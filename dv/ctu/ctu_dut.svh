logic clk;
logic rst_n;

logic             slice_valid;
logic             slice_ready;
slice_rec_t       slice_rec;
bin_req_t         bin_req;
bin_rsp_t         bin_rsp;
logic             tu_valid;
logic             tu_ready;
tu_rec_t          tu_rec;
logic             resid_busy;
bin_rsp_t         resid_rsp;
logic             cu_valid;
logic             cu_ready;
cu_rec_t          cu_rec;
logic             pred_valid;
logic             pred_ready;
pred_rec_t        pred_rec;
logic             lf_valid;
logic             lf_ready;
lf_rec_t          lf_rec;
logic             progress_valid;
ctu_progress_t    progress;
logic             held;
logic             query_valid;
logic             query_ready;
conceal_query_t   query;
logic             conceal_rsp_valid;
conceal_rsp_t     conceal_rsp;
logic             abort_valid;
job_t             abort_job;
logic             kill_valid;
job_t             kill_job;
logic             job_start_valid;
job_t             job_start;
logic             killed;
logic             err_valid;
err_event_t       err;

logic             first_valid;
bin_req_t         first_req;

nv_ctu u_dut (
  .i_clk(clk),
  .i_rst_n(rst_n),
  .i_slice_valid(slice_valid),
  .o_slice_ready(slice_ready),
  .i_slice(slice_rec),
  .o_bin_req(bin_req),
  .i_bin_rsp(bin_rsp),
  .o_tu_cmd_valid(tu_valid),
  .i_tu_cmd_ready(tu_ready),
  .o_tu_cmd(tu_rec),
  .o_resid_first_valid(first_valid),
  .o_resid_first_req(first_req),
  .i_resid_busy(resid_busy),
  .i_resid_bin_ack(resid_rsp.ack),
  .i_resid_bin_pos(resid_rsp.bit_pos),
  .o_cu_valid(cu_valid),
  .i_cu_ready(cu_ready),
  .o_cu(cu_rec),
  .o_pred_valid(pred_valid),
  .i_pred_ready(pred_ready),
  .o_pred(pred_rec),
  .o_lf_valid(lf_valid),
  .i_lf_ready(lf_ready),
  .o_lf(lf_rec),
  .o_progress_valid(progress_valid),
  .o_progress(progress),
  .o_held(held),
  .o_conceal_query_valid(query_valid),
  .i_conceal_query_ready(query_ready),
  .o_conceal_query(query),
  .i_conceal_rsp_valid(conceal_rsp_valid),
  .i_conceal_rsp(conceal_rsp),
  .i_abort_valid(abort_valid),
  .i_abort(abort_job),
  .i_kill_valid(kill_valid),
  .i_kill(kill_job),
  .i_job_start_valid(job_start_valid),
  .i_job_start(job_start),
  .o_killed(killed),
  .o_err_valid(err_valid),
  .o_err(err)
);

