logic       cmd_valid;
logic       cmd_ready;
tu_rec_t    cmd;
logic       first_valid;
bin_req_t   first_req;
logic       resid_busy;
logic       resid_held;
logic       tu_valid;
logic       tu_ready;
tu_rec_t    tu;
logic       killed = 1'b0;
logic       err_valid;
err_event_t err;

nv_resid u_dut (
  .i_clk(clk),
  .i_rst_n(rst_n),
  .i_tu_cmd_valid(cmd_valid),
  .o_tu_cmd_ready(cmd_ready),
  .i_tu_cmd(cmd),
  .i_first_valid(first_valid),
  .i_first_req(first_req),
  .o_busy(resid_busy),
  .o_held(resid_held),
  .o_bin_req(resid_req),
  .i_bin_rsp(resid_rsp),
  .o_tu_valid(tu_valid),
  .i_tu_ready(tu_ready),
  .o_tu(tu),
  .i_killed(killed),
  .o_err_valid(err_valid),
  .o_err(err)
);
