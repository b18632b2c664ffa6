module nv_vdec #(
  parameter int unsigned NUM_STREAMS    = 16,
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH  = 10
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_s_axil_awvalid,
  output logic o_s_axil_awready,
  input  logic [nv_axi_pkg::LITE_ADDR_W-1:0] i_s_axil_awaddr,
  input  logic [2:0] i_s_axil_awprot,
  input  logic i_s_axil_wvalid,
  output logic o_s_axil_wready,
  input  logic [nv_axi_pkg::LITE_DATA_W-1:0] i_s_axil_wdata,
  input  logic [nv_axi_pkg::LITE_DATA_W/8-1:0] i_s_axil_wstrb,
  output logic o_s_axil_bvalid,
  input  logic i_s_axil_bready,
  output logic [1:0] o_s_axil_bresp,
  input  logic i_s_axil_arvalid,
  output logic o_s_axil_arready,
  input  logic [nv_axi_pkg::LITE_ADDR_W-1:0] i_s_axil_araddr,
  input  logic [2:0] i_s_axil_arprot,
  output logic o_s_axil_rvalid,
  input  logic i_s_axil_rready,
  output logic [nv_axi_pkg::LITE_DATA_W-1:0] o_s_axil_rdata,
  output logic [1:0] o_s_axil_rresp,
  output logic o_irq,
  output logic o_m_axi_awvalid,
  input  logic i_m_axi_awready,
  output logic [nv_axi_pkg::AXI_ID_W-1:0] o_m_axi_awid,
  output logic [nv_axi_pkg::AXI_ADDR_W-1:0] o_m_axi_awaddr,
  output logic [7:0] o_m_axi_awlen,
  output logic [2:0] o_m_axi_awsize,
  output logic [1:0] o_m_axi_awburst,
  output logic [3:0] o_m_axi_awcache,
  output logic [2:0] o_m_axi_awprot,
  output logic o_m_axi_wvalid,
  input  logic i_m_axi_wready,
  output logic [nv_axi_pkg::AXI_DATA_W-1:0] o_m_axi_wdata,
  output logic [nv_axi_pkg::AXI_STRB_W-1:0] o_m_axi_wstrb,
  output logic o_m_axi_wlast,
  input  logic i_m_axi_bvalid,
  output logic o_m_axi_bready,
  input  logic [nv_axi_pkg::AXI_ID_W-1:0] i_m_axi_bid,
  input  logic [1:0] i_m_axi_bresp,
  output logic o_m_axi_arvalid,
  input  logic i_m_axi_arready,
  output logic [nv_axi_pkg::AXI_ID_W-1:0] o_m_axi_arid,
  output logic [nv_axi_pkg::AXI_ADDR_W-1:0] o_m_axi_araddr,
  output logic [7:0] o_m_axi_arlen,
  output logic [2:0] o_m_axi_arsize,
  output logic [1:0] o_m_axi_arburst,
  output logic [3:0] o_m_axi_arcache,
  output logic [2:0] o_m_axi_arprot,
  input  logic i_m_axi_rvalid,
  output logic o_m_axi_rready,
  input  logic [nv_axi_pkg::AXI_ID_W-1:0] i_m_axi_rid,
  input  logic [nv_axi_pkg::AXI_DATA_W-1:0] i_m_axi_rdata,
  input  logic [1:0] i_m_axi_rresp,
  input  logic i_m_axi_rlast
);

  import nv_pkg::*;

  logic fe_job_valid;
  logic fe_job_ready;
  nv_pkg::job_start_t fe_job;
  logic hdr_job_valid;
  logic hdr_job_ready;
  nv_pkg::job_start_t hdr_job;
  logic kill_valid;
  nv_pkg::job_t kill;
  logic ctu_killed;
  logic ctu_abort_valid;
  nv_pkg::job_t ctu_abort;
  logic bounds_valid;
  nv_axi_pkg::job_bounds_t bounds;
  nv_pkg::job_t bounds_job;
  logic progress_valid;
  nv_pkg::ctu_progress_t progress;
  logic ctu_held;
  logic resid_held;
  logic conceal_query_valid;
  logic conceal_query_ready;
  nv_pkg::conceal_query_t conceal_query;
  logic conceal_rsp_valid;
  nv_pkg::conceal_rsp_t conceal_rsp;
  logic pic_info_valid;
  logic hdr_poc_valid;
  nv_pkg::hdr_poc_t hdr_poc;
  nv_pkg::pic_info_t pic_info;
  logic pic_done_valid;
  nv_pkg::job_t pic_done;
  logic job_done_valid;
  nv_pkg::job_t job_done;
  logic job_done_damaged;
  nv_pkg::pic_release_t inter_release;
  logic cabac_busy;
  logic [2:0] cabac_bins;
  logic bs_rd_req_valid;
  logic bs_rd_req_ready;
  nv_axi_pkg::mem_rd_req_t bs_rd_req;
  logic bs_rd_data_valid;
  nv_axi_pkg::mem_rd_data_t bs_rd_data;
  logic desc_rd_req_valid;
  logic desc_rd_req_ready;
  nv_axi_pkg::mem_rd_req_t desc_rd_req;
  logic desc_rd_data_valid;
  nv_axi_pkg::mem_rd_data_t desc_rd_data;
  logic ps_rd_req_valid;
  logic ps_rd_req_ready;
  nv_axi_pkg::mem_rd_req_t ps_rd_req;
  logic ps_rd_data_valid;
  nv_axi_pkg::mem_rd_data_t ps_rd_data;
  logic mf_rd_req_valid;
  logic mf_rd_req_ready;
  nv_axi_pkg::mem_rd_req_t mf_rd_req;
  logic mf_rd_data_valid;
  nv_axi_pkg::mem_rd_data_t mf_rd_data;
  logic ref_rd_req_valid;
  logic ref_rd_req_ready;
  nv_axi_pkg::mem_rd_req_t ref_rd_req;
  logic ref_rd_data_valid;
  nv_axi_pkg::mem_rd_data_t ref_rd_data;
  logic pic_wr_req_valid;
  logic pic_wr_req_ready;
  nv_axi_pkg::mem_wr_req_t pic_wr_req;
  logic pic_wr_data_valid;
  logic pic_wr_data_ready;
  nv_axi_pkg::mem_wr_data_t pic_wr_data;
  logic pic_wr_rsp_valid;
  nv_axi_pkg::mem_wr_rsp_t pic_wr_rsp;
  logic mfw_wr_req_valid;
  logic mfw_wr_req_ready;
  nv_axi_pkg::mem_wr_req_t mfw_wr_req;
  logic mfw_wr_data_valid;
  logic mfw_wr_data_ready;
  nv_axi_pkg::mem_wr_data_t mfw_wr_data;
  logic mfw_wr_rsp_valid;
  nv_axi_pkg::mem_wr_rsp_t mfw_wr_rsp;
  logic psw_wr_req_valid;
  logic psw_wr_req_ready;
  nv_axi_pkg::mem_wr_req_t psw_wr_req;
  logic psw_wr_data_valid;
  logic psw_wr_data_ready;
  nv_axi_pkg::mem_wr_data_t psw_wr_data;
  logic psw_wr_rsp_valid;
  nv_axi_pkg::mem_wr_rsp_t psw_wr_rsp;
  nv_pkg::ring_port_t hring;
  nv_pkg::ring_ctl_t hring_ctl;
  nv_pkg::ring_port_t dring;
  nv_pkg::ring_ctl_t dring_ctl;
  logic la_valid;
  logic la_ready;
  nv_pkg::lookahead_t la;
  logic slice_valid;
  logic slice_ready;
  nv_pkg::slice_rec_t slice;
  nv_pkg::bin_req_t ctu_bin_req;
  nv_pkg::bin_rsp_t ctu_bin_rsp;
  nv_pkg::bin_req_t resid_bin_req;
  nv_pkg::bin_rsp_t resid_bin_rsp;
  logic tu_cmd_valid;
  logic tu_cmd_ready;
  nv_pkg::tu_rec_t tu_cmd;
  logic resid_busy;
  logic resid_first_valid;
  nv_pkg::bin_req_t resid_first_req;
  logic cu_valid;
  logic cu_ready;
  nv_pkg::cu_rec_t cu;
  logic pred_valid;
  logic pred_ready;
  nv_pkg::pred_rec_t pred;
  logic lf_valid;
  logic lf_ready;
  nv_pkg::lf_rec_t lf;
  logic tu_valid;
  logic tu_ready;
  nv_pkg::tu_rec_t tu;
  nv_pkg::watermark_t wm;
  logic mv_valid;
  logic mv_ready;
  nv_pkg::mv_rec_t mv;
  logic motion_edge_valid;
  logic motion_edge_ready;
  nv_pkg::edge_rec_t motion_edge;
  logic mf_valid;
  logic mf_ready;
  nv_pkg::mf_rec_t mf;
  logic ipred_valid;
  logic ipred_ready;
  nv_pkg::ipred_rec_t ipred;
  logic resid_valid;
  logic resid_ready;
  nv_pkg::resid_rec_t resid;
  logic recon_valid;
  logic recon_ready;
  nv_pkg::recon_rec_t recon;
  logic dbk_valid;
  logic dbk_ready;
  nv_pkg::dbk_rec_t dbk;
  logic [NUM_ERR_SRC-1:0] err_valid;
  err_event_t [NUM_ERR_SRC-1:0] err;
  logic [nv_pkg::AXI_ERR_QUEUES-1:0] axi_err_lost;
  nv_pkg::job_t [nv_pkg::AXI_ERR_QUEUES-1:0] axi_err_lost_job;
  logic [nv_pkg::MAX_JOBS-1:0] axi_err_busy;

  // ctl
  nv_ctl #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_ctl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_s_axil_awvalid(i_s_axil_awvalid),
    .o_s_axil_awready(o_s_axil_awready),
    .i_s_axil_awaddr(i_s_axil_awaddr),
    .i_s_axil_awprot(i_s_axil_awprot),
    .i_s_axil_wvalid(i_s_axil_wvalid),
    .o_s_axil_wready(o_s_axil_wready),
    .i_s_axil_wdata(i_s_axil_wdata),
    .i_s_axil_wstrb(i_s_axil_wstrb),
    .o_s_axil_bvalid(o_s_axil_bvalid),
    .i_s_axil_bready(i_s_axil_bready),
    .o_s_axil_bresp(o_s_axil_bresp),
    .i_s_axil_arvalid(i_s_axil_arvalid),
    .o_s_axil_arready(o_s_axil_arready),
    .i_s_axil_araddr(i_s_axil_araddr),
    .i_s_axil_arprot(i_s_axil_arprot),
    .o_s_axil_rvalid(o_s_axil_rvalid),
    .i_s_axil_rready(i_s_axil_rready),
    .o_s_axil_rdata(o_s_axil_rdata),
    .o_s_axil_rresp(o_s_axil_rresp),
    .o_irq(o_irq),
    .o_fe_job_valid(fe_job_valid),
    .i_fe_job_ready(fe_job_ready),
    .o_fe_job(fe_job),
    .o_hdr_job_valid(hdr_job_valid),
    .i_hdr_job_ready(hdr_job_ready),
    .o_hdr_job(hdr_job),
    .o_kill_valid(kill_valid),
    .o_kill(kill),
    .o_ctu_abort_valid(ctu_abort_valid),
    .o_ctu_abort(ctu_abort),
    .o_bounds_valid(bounds_valid),
    .o_bounds(bounds),
    .o_bounds_job(bounds_job),
    .i_progress_valid(progress_valid),
    .i_progress(progress),
    .i_fe_held(ctu_held),
    .i_conceal_query_valid(conceal_query_valid),
    .o_conceal_query_ready(conceal_query_ready),
    .i_conceal_query(conceal_query),
    .o_conceal_rsp_valid(conceal_rsp_valid),
    .o_conceal_rsp(conceal_rsp),
    .i_pic_info_valid(pic_info_valid),
    .i_pic_info(pic_info),
    .i_hdr_poc_valid(hdr_poc_valid),
    .i_hdr_poc(hdr_poc),
    .i_pic_done_valid(pic_done_valid),
    .i_pic_done(pic_done),
    .o_job_done_valid(job_done_valid),
    .o_job_done(job_done),
    .o_job_done_damaged(job_done_damaged),
    .i_cabac_busy(cabac_busy),
    .i_cabac_bins(cabac_bins),
    .i_err_valid(err_valid),
    .i_err(err),
    .i_axi_err_lost(axi_err_lost),
    .i_axi_err_lost_job(axi_err_lost_job),
    .i_axi_err_busy(axi_err_busy)
  );

  // axi
  nv_axi #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_axi (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_m_axi_awvalid(o_m_axi_awvalid),
    .i_m_axi_awready(i_m_axi_awready),
    .o_m_axi_awid(o_m_axi_awid),
    .o_m_axi_awaddr(o_m_axi_awaddr),
    .o_m_axi_awlen(o_m_axi_awlen),
    .o_m_axi_awsize(o_m_axi_awsize),
    .o_m_axi_awburst(o_m_axi_awburst),
    .o_m_axi_awcache(o_m_axi_awcache),
    .o_m_axi_awprot(o_m_axi_awprot),
    .o_m_axi_wvalid(o_m_axi_wvalid),
    .i_m_axi_wready(i_m_axi_wready),
    .o_m_axi_wdata(o_m_axi_wdata),
    .o_m_axi_wstrb(o_m_axi_wstrb),
    .o_m_axi_wlast(o_m_axi_wlast),
    .i_m_axi_bvalid(i_m_axi_bvalid),
    .o_m_axi_bready(o_m_axi_bready),
    .i_m_axi_bid(i_m_axi_bid),
    .i_m_axi_bresp(i_m_axi_bresp),
    .o_m_axi_arvalid(o_m_axi_arvalid),
    .i_m_axi_arready(i_m_axi_arready),
    .o_m_axi_arid(o_m_axi_arid),
    .o_m_axi_araddr(o_m_axi_araddr),
    .o_m_axi_arlen(o_m_axi_arlen),
    .o_m_axi_arsize(o_m_axi_arsize),
    .o_m_axi_arburst(o_m_axi_arburst),
    .o_m_axi_arcache(o_m_axi_arcache),
    .o_m_axi_arprot(o_m_axi_arprot),
    .i_m_axi_rvalid(i_m_axi_rvalid),
    .o_m_axi_rready(o_m_axi_rready),
    .i_m_axi_rid(i_m_axi_rid),
    .i_m_axi_rdata(i_m_axi_rdata),
    .i_m_axi_rresp(i_m_axi_rresp),
    .i_m_axi_rlast(i_m_axi_rlast),
    .i_bs_rd_req_valid(bs_rd_req_valid),
    .o_bs_rd_req_ready(bs_rd_req_ready),
    .i_bs_rd_req(bs_rd_req),
    .o_bs_rd_data_valid(bs_rd_data_valid),
    .o_bs_rd_data(bs_rd_data),
    .i_desc_rd_req_valid(desc_rd_req_valid),
    .o_desc_rd_req_ready(desc_rd_req_ready),
    .i_desc_rd_req(desc_rd_req),
    .o_desc_rd_data_valid(desc_rd_data_valid),
    .o_desc_rd_data(desc_rd_data),
    .i_ps_rd_req_valid(ps_rd_req_valid),
    .o_ps_rd_req_ready(ps_rd_req_ready),
    .i_ps_rd_req(ps_rd_req),
    .o_ps_rd_data_valid(ps_rd_data_valid),
    .o_ps_rd_data(ps_rd_data),
    .i_mf_rd_req_valid(mf_rd_req_valid),
    .o_mf_rd_req_ready(mf_rd_req_ready),
    .i_mf_rd_req(mf_rd_req),
    .o_mf_rd_data_valid(mf_rd_data_valid),
    .o_mf_rd_data(mf_rd_data),
    .i_ref_rd_req_valid(ref_rd_req_valid),
    .o_ref_rd_req_ready(ref_rd_req_ready),
    .i_ref_rd_req(ref_rd_req),
    .o_ref_rd_data_valid(ref_rd_data_valid),
    .o_ref_rd_data(ref_rd_data),
    .i_pic_wr_req_valid(pic_wr_req_valid),
    .o_pic_wr_req_ready(pic_wr_req_ready),
    .i_pic_wr_req(pic_wr_req),
    .i_pic_wr_data_valid(pic_wr_data_valid),
    .o_pic_wr_data_ready(pic_wr_data_ready),
    .i_pic_wr_data(pic_wr_data),
    .o_pic_wr_rsp_valid(pic_wr_rsp_valid),
    .o_pic_wr_rsp(pic_wr_rsp),
    .i_mfw_wr_req_valid(mfw_wr_req_valid),
    .o_mfw_wr_req_ready(mfw_wr_req_ready),
    .i_mfw_wr_req(mfw_wr_req),
    .i_mfw_wr_data_valid(mfw_wr_data_valid),
    .o_mfw_wr_data_ready(mfw_wr_data_ready),
    .i_mfw_wr_data(mfw_wr_data),
    .o_mfw_wr_rsp_valid(mfw_wr_rsp_valid),
    .o_mfw_wr_rsp(mfw_wr_rsp),
    .i_psw_wr_req_valid(psw_wr_req_valid),
    .o_psw_wr_req_ready(psw_wr_req_ready),
    .i_psw_wr_req(psw_wr_req),
    .i_psw_wr_data_valid(psw_wr_data_valid),
    .o_psw_wr_data_ready(psw_wr_data_ready),
    .i_psw_wr_data(psw_wr_data),
    .o_psw_wr_rsp_valid(psw_wr_rsp_valid),
    .o_psw_wr_rsp(psw_wr_rsp),
    .i_bounds_valid(bounds_valid),
    .i_bounds(bounds),
    .i_bounds_job(bounds_job),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_AXI]),
    .o_err(err[nv_pkg::ERR_SRC_AXI]),
    .o_err_lost(axi_err_lost),
    .o_err_lost_job(axi_err_lost_job),
    .o_err_busy(axi_err_busy)
  );

  // bsdma
  nv_bsdma #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_bsdma (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job_valid(fe_job_valid),
    .o_job_ready(fe_job_ready),
    .i_job(fe_job),
    .i_kill_valid(kill_valid),
    .i_kill(kill),
    .o_desc_rd_req_valid(desc_rd_req_valid),
    .i_desc_rd_req_ready(desc_rd_req_ready),
    .o_desc_rd_req(desc_rd_req),
    .i_desc_rd_data_valid(desc_rd_data_valid),
    .i_desc_rd_data(desc_rd_data),
    .o_bs_rd_req_valid(bs_rd_req_valid),
    .i_bs_rd_req_ready(bs_rd_req_ready),
    .o_bs_rd_req(bs_rd_req),
    .i_bs_rd_data_valid(bs_rd_data_valid),
    .i_bs_rd_data(bs_rd_data),
    .o_hring(hring),
    .i_hring_ctl(hring_ctl),
    .o_dring(dring),
    .i_dring_ctl(dring_ctl),
    .o_la_valid(la_valid),
    .i_la_ready(la_ready),
    .o_la(la),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_BSDMA]),
    .o_err(err[nv_pkg::ERR_SRC_BSDMA])
  );

  // hdr

  nv_hdr #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_hdr (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job_valid(hdr_job_valid),
    .o_job_ready(hdr_job_ready),
    .i_job(hdr_job),
    .i_job_start_valid(fe_job_valid && fe_job_ready),
    .i_job_start(fe_job.job),
    .i_kill_valid(kill_valid),
    .i_kill(kill),
    .i_hring(hring),
    .o_hring_ctl(hring_ctl),
    .i_la_valid(la_valid),
    .o_la_ready(la_ready),
    .i_la(la),
    .o_ps_rd_req_valid(ps_rd_req_valid),
    .i_ps_rd_req_ready(ps_rd_req_ready),
    .o_ps_rd_req(ps_rd_req),
    .i_ps_rd_data_valid(ps_rd_data_valid),
    .i_ps_rd_data(ps_rd_data),
    .o_psw_wr_req_valid(psw_wr_req_valid),
    .i_psw_wr_req_ready(psw_wr_req_ready),
    .o_psw_wr_req(psw_wr_req),
    .o_psw_wr_data_valid(psw_wr_data_valid),
    .i_psw_wr_data_ready(psw_wr_data_ready),
    .o_psw_wr_data(psw_wr_data),
    .i_psw_wr_rsp_valid(psw_wr_rsp_valid),
    .i_psw_wr_rsp(psw_wr_rsp),
    .o_slice_valid(slice_valid),
    .i_slice_ready(slice_ready),
    .o_slice(slice),
    .o_pic_info_valid(pic_info_valid),
    .o_pic_info(pic_info),
    .o_poc_valid(hdr_poc_valid),
    .o_poc(hdr_poc),
    .i_job_done_valid(job_done_valid),
    .i_job_done(job_done),
    .i_job_done_damaged(job_done_damaged),
    .i_release(inter_release),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_HDR]),
    .o_err(err[nv_pkg::ERR_SRC_HDR])
  );

  // cabac
  nv_cabac #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_cabac (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_dring(dring),
    .o_dring_ctl(dring_ctl),
    .i_ctu_bin_req(ctu_bin_req),
    .o_ctu_bin_rsp(ctu_bin_rsp),
    .i_resid_bin_req(resid_bin_req),
    .o_resid_bin_rsp(resid_bin_rsp),
    .i_held(ctu_held || resid_held),
    .o_busy(cabac_busy),
    .o_bins(cabac_bins)
  );

  // ctu
  nv_ctu #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_ctu (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_slice_valid(slice_valid),
    .o_slice_ready(slice_ready),
    .i_slice(slice),
    .o_bin_req(ctu_bin_req),
    .i_bin_rsp(ctu_bin_rsp),
    .o_tu_cmd_valid(tu_cmd_valid),
    .i_tu_cmd_ready(tu_cmd_ready),
    .o_tu_cmd(tu_cmd),
    .o_resid_first_valid(resid_first_valid),
    .o_resid_first_req(resid_first_req),
    .i_resid_busy(resid_busy),
    .i_resid_bin_ack(resid_bin_rsp.ack),
    .i_resid_bin_pos(resid_bin_rsp.bit_pos),
    .o_cu_valid(cu_valid),
    .i_cu_ready(cu_ready),
    .o_cu(cu),
    .o_pred_valid(pred_valid),
    .i_pred_ready(pred_ready),
    .o_pred(pred),
    .o_lf_valid(lf_valid),
    .i_lf_ready(lf_ready),
    .o_lf(lf),
    .o_progress_valid(progress_valid),
    .o_progress(progress),
    .o_held(ctu_held),
    .o_conceal_query_valid(conceal_query_valid),
    .i_conceal_query_ready(conceal_query_ready),
    .o_conceal_query(conceal_query),
    .i_conceal_rsp_valid(conceal_rsp_valid),
    .i_conceal_rsp(conceal_rsp),
    .i_abort_valid(ctu_abort_valid),
    .i_abort(ctu_abort),
    .i_kill_valid(kill_valid),
    .i_kill(kill),
    .i_job_start_valid(fe_job_valid && fe_job_ready),
    .i_job_start(fe_job.job),
    .o_killed(ctu_killed),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_CTU]),
    .o_err(err[nv_pkg::ERR_SRC_CTU])
  );

  // resid
  nv_resid #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_resid (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tu_cmd_valid(tu_cmd_valid),
    .o_tu_cmd_ready(tu_cmd_ready),
    .i_tu_cmd(tu_cmd),
    .i_first_valid(resid_first_valid),
    .i_first_req(resid_first_req),
    .o_busy(resid_busy),
    .o_held(resid_held),
    .o_bin_req(resid_bin_req),
    .i_bin_rsp(resid_bin_rsp),
    .o_tu_valid(tu_valid),
    .i_tu_ready(tu_ready),
    .o_tu(tu),
    .i_killed(ctu_killed),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_RESID]),
    .o_err(err[nv_pkg::ERR_SRC_RESID])
  );

  // mvd
  nv_mvd #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_mvd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cu_valid(cu_valid),
    .o_cu_ready(cu_ready),
    .i_cu(cu),
    .o_mf_rd_req_valid(mf_rd_req_valid),
    .i_mf_rd_req_ready(mf_rd_req_ready),
    .o_mf_rd_req(mf_rd_req),
    .i_mf_rd_data_valid(mf_rd_data_valid),
    .i_mf_rd_data(mf_rd_data),
    .i_wm(wm),
    .o_mv_valid(mv_valid),
    .i_mv_ready(mv_ready),
    .o_mv(mv),
    .o_motion_edge_valid(motion_edge_valid),
    .i_motion_edge_ready(motion_edge_ready),
    .o_motion_edge(motion_edge),
    .o_mf_valid(mf_valid),
    .i_mf_ready(mf_ready),
    .o_mf(mf)
  );

  // a failing motion-field read is recorded by nv_axi, and nv_mvd goes on with zeroed motion
  assign err_valid[nv_pkg::ERR_SRC_MVD] = 1'b0;
  assign err[nv_pkg::ERR_SRC_MVD]       = '0;

  // inter
  nv_inter #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_inter (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mv_valid(mv_valid),
    .o_mv_ready(mv_ready),
    .i_mv(mv),
    .o_ref_rd_req_valid(ref_rd_req_valid),
    .i_ref_rd_req_ready(ref_rd_req_ready),
    .o_ref_rd_req(ref_rd_req),
    .i_ref_rd_data_valid(ref_rd_data_valid),
    .i_ref_rd_data(ref_rd_data),
    .i_wm(wm),
    .o_ipred_valid(ipred_valid),
    .i_ipred_ready(ipred_ready),
    .o_ipred(ipred),
    .o_release(inter_release),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_INTER]),
    .o_err(err[nv_pkg::ERR_SRC_INTER])
  );

  // itq
  nv_itq #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_itq (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tu_valid(tu_valid),
    .o_tu_ready(tu_ready),
    .i_tu(tu),
    .o_resid_valid(resid_valid),
    .i_resid_ready(resid_ready),
    .o_resid(resid),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_ITQ]),
    .o_err(err[nv_pkg::ERR_SRC_ITQ])
  );

  // intra
  nv_intra #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_intra (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_pred_valid(pred_valid),
    .o_pred_ready(pred_ready),
    .i_pred(pred),
    .i_resid_valid(resid_valid),
    .o_resid_ready(resid_ready),
    .i_resid(resid),
    .i_ipred_valid(ipred_valid),
    .o_ipred_ready(ipred_ready),
    .i_ipred(ipred),
    .o_recon_valid(recon_valid),
    .i_recon_ready(recon_ready),
    .o_recon(recon),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_INTRA]),
    .o_err(err[nv_pkg::ERR_SRC_INTRA])
  );

  // dbf
  nv_dbf #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_dbf (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_recon_valid(recon_valid),
    .o_recon_ready(recon_ready),
    .i_recon(recon),
    .i_lf_valid(lf_valid),
    .o_lf_ready(lf_ready),
    .i_lf(lf),
    .i_motion_edge_valid(motion_edge_valid),
    .o_motion_edge_ready(motion_edge_ready),
    .i_motion_edge(motion_edge),
    .o_dbk_valid(dbk_valid),
    .i_dbk_ready(dbk_ready),
    .o_dbk(dbk),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_DBF]),
    .o_err(err[nv_pkg::ERR_SRC_DBF])
  );

  // sao
  nv_sao #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_sao (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_dbk_valid(dbk_valid),
    .o_dbk_ready(dbk_ready),
    .i_dbk(dbk),
    .i_mf_valid(mf_valid),
    .o_mf_ready(mf_ready),
    .i_mf(mf),
    .o_pic_wr_req_valid(pic_wr_req_valid),
    .i_pic_wr_req_ready(pic_wr_req_ready),
    .o_pic_wr_req(pic_wr_req),
    .o_pic_wr_data_valid(pic_wr_data_valid),
    .i_pic_wr_data_ready(pic_wr_data_ready),
    .o_pic_wr_data(pic_wr_data),
    .i_pic_wr_rsp_valid(pic_wr_rsp_valid),
    .i_pic_wr_rsp(pic_wr_rsp),
    .o_mfw_wr_req_valid(mfw_wr_req_valid),
    .i_mfw_wr_req_ready(mfw_wr_req_ready),
    .o_mfw_wr_req(mfw_wr_req),
    .o_mfw_wr_data_valid(mfw_wr_data_valid),
    .i_mfw_wr_data_ready(mfw_wr_data_ready),
    .o_mfw_wr_data(mfw_wr_data),
    .i_mfw_wr_rsp_valid(mfw_wr_rsp_valid),
    .i_mfw_wr_rsp(mfw_wr_rsp),
    .o_wm(wm),
    .o_pic_done_valid(pic_done_valid),
    .o_pic_done(pic_done),
    .o_err_valid(err_valid[nv_pkg::ERR_SRC_SAO]),
    .o_err(err[nv_pkg::ERR_SRC_SAO])
  );

`ifndef SYNTHESIS
  // stream order of the job slots, and whether nv_sao has written each slot's picture since its start
  logic [31:0]                 start_count_r;
  logic [31:0]                 start_order_r [nv_pkg::MAX_JOBS];
  logic [nv_pkg::MAX_JOBS-1:0] written_r;
  logic [31:0]                 entered_order_r;
  logic                        entered_any_r;
  logic                        sao_pic_enter;
  nv_pkg::job_t                sao_pic_job;

  assign sao_pic_enter = u_sao.pic_push;
  assign sao_pic_job   = u_sao.pic.job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_count_r   <= '0;
      written_r       <= '0;
      entered_order_r <= '0;
      entered_any_r   <= 1'b0;
      for (int job = 0; job < nv_pkg::MAX_JOBS; job++) begin
        start_order_r[job] <= '0;
      end
    end else begin
      if (hdr_job_valid && hdr_job_ready) begin
        start_count_r                <= start_count_r + 1'b1;
        start_order_r[hdr_job.job]   <= start_count_r;
        written_r[hdr_job.job]       <= 1'b0;
      end
      if (pic_done_valid) begin
        written_r[pic_done] <= 1'b1;
      end
      if (sao_pic_enter) begin
        entered_order_r <= start_order_r[sao_pic_job];
        entered_any_r   <= 1'b1;
      end
    end
  end

  // a slot started after the reading picture was reused, which happens only once its earlier job has completed
  function automatic logic written_before(input nv_pkg::job_t ref_job, input nv_pkg::job_t reader);
    return written_r[ref_job] || $signed(start_order_r[ref_job] - start_order_r[reader]) > 0;
  endfunction

  // pictures enter nv_sao in the order nv_hdr started their jobs
  property p_sao_stream_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (sao_pic_enter && entered_any_r) |-> $signed(start_order_r[sao_pic_job] - entered_order_r) > 0;
  endproperty
  assert property (p_sao_stream_order)
    else $error("a picture of job %0d enters nv_sao out of stream order", $sampled(sao_pic_job));

  // a read that goes ahead of a reference in flight while wm names another picture, or none, must find the
  // reference written
  property p_tile_read_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (u_inter.u_cache.u_fill.miss_pop && u_inter.u_cache.u_fill.miss_head.in_flight
       && !(wm.active && wm.job == u_inter.u_cache.u_fill.miss_head.ref_job))
        |-> written_before(u_inter.u_cache.u_fill.miss_head.ref_job, u_inter.u_cache.u_fill.miss_head.job);
  endproperty
  assert property (p_tile_read_order)
    else $error("nv_inter reads job %0d's picture ahead of its pic_done", $sampled(u_inter.u_cache.u_fill.miss_head.ref_job));

  property p_col_read_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (u_mvd.u_col.pend_push && u_mvd.u_col.in_flight_r && !(wm.active && wm.job == u_mvd.u_col.pic_job_r))
        |-> written_before(u_mvd.u_col.pic_job_r, u_mvd.u_col.job_r);
  endproperty
  assert property (p_col_read_order)
    else $error("nv_mvd reads job %0d's motion field ahead of its pic_done", $sampled(u_mvd.u_col.pic_job_r));
`endif

endmodule
