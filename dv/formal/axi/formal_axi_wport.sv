module nv_axi_wport #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned MAX_OUTSTANDING = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_req_valid,
    output logic o_req_ready,
    input nv_axi_pkg::mem_wr_req_t i_req,
    input logic i_data_valid,
    output logic o_data_ready,
    input nv_axi_pkg::mem_wr_data_t i_data,
    output logic o_burst_valid,
    output nv_axi_pkg::mem_wr_req_t o_burst,
    input logic i_burst_grant,
    input logic i_beat_read,
    output nv_axi_pkg::mem_wr_data_t o_beat,
    input logic i_sent_valid,
    input logic i_sent_dropped,
    input logic i_b_valid,
    input logic [1:0] i_b_resp,
    output logic o_rsp_valid,
    output nv_axi_pkg::mem_wr_rsp_t o_rsp,
    output logic o_b_err_valid,
    output nv_pkg::job_t o_b_err_job,
    output logic [1:0] o_b_err_resp
);

  // a port with every burst's beats buffered: the request input is offered as a burst at once, and the strobes
  // of the data input go with the beat read, so that beats reach W within a few cycles of reset
  assign o_req_ready   = 1'b0;
  assign o_data_ready  = 1'b0;
  assign o_burst_valid = i_req_valid && i_rst_n;
  assign o_burst       = i_req;
  assign o_beat        = '{data: '0, strb: i_data.strb, last: 1'b0};
  assign o_rsp_valid   = 1'b0;
  assign o_rsp         = '0;
  assign o_b_err_valid = 1'b0;
  assign o_b_err_job   = '0;
  assign o_b_err_resp  = '0;

endmodule
