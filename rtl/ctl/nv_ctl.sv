module nv_ctl #(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned MAX_PIC_WIDTH = 4096,
    parameter int unsigned MAX_PIC_HEIGHT = 2176,
    parameter int unsigned MAX_BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_s_axil_awvalid,
    output logic o_s_axil_awready,
    input logic [nv_axi_pkg::LITE_ADDR_W-1:0] i_s_axil_awaddr,
    input logic [2:0] i_s_axil_awprot,
    input logic i_s_axil_wvalid,
    output logic o_s_axil_wready,
    input logic [nv_axi_pkg::LITE_DATA_W-1:0] i_s_axil_wdata,
    input logic [nv_axi_pkg::LITE_DATA_W/8-1:0] i_s_axil_wstrb,
    output logic o_s_axil_bvalid,
    input logic i_s_axil_bready,
    output logic [1:0] o_s_axil_bresp,
    input logic i_s_axil_arvalid,
    output logic o_s_axil_arready,
    input logic [nv_axi_pkg::LITE_ADDR_W-1:0] i_s_axil_araddr,
    input logic [2:0] i_s_axil_arprot,
    output logic o_s_axil_rvalid,
    input logic i_s_axil_rready,
    output logic [nv_axi_pkg::LITE_DATA_W-1:0] o_s_axil_rdata,
    output logic [1:0] o_s_axil_rresp,
    output logic o_irq,
    output logic o_fe_job_valid,
    input logic i_fe_job_ready,
    output nv_pkg::job_start_t o_fe_job,
    output logic o_hdr_job_valid,
    input logic i_hdr_job_ready,
    output nv_pkg::job_start_t o_hdr_job,
    output logic o_kill_valid,
    output nv_pkg::job_t o_kill,
    output logic o_ctu_abort_valid,
    output nv_pkg::job_t o_ctu_abort,
    output logic o_bounds_valid,
    output nv_axi_pkg::job_bounds_t o_bounds,
    output nv_pkg::job_t o_bounds_job,
    input logic i_progress_valid,
    input nv_pkg::ctu_progress_t i_progress,
    input logic i_fe_held,
    input logic i_conceal_query_valid,
    output logic o_conceal_query_ready,
    input nv_pkg::conceal_query_t i_conceal_query,
    output logic o_conceal_rsp_valid,
    output nv_pkg::conceal_rsp_t o_conceal_rsp,
    input logic i_pic_info_valid,
    input nv_pkg::pic_info_t i_pic_info,
    input logic i_hdr_poc_valid,
    input nv_pkg::hdr_poc_t i_hdr_poc,
    input logic i_pic_done_valid,
    input nv_pkg::job_t i_pic_done,
    output logic o_job_done_valid,
    output nv_pkg::job_t o_job_done,
    output logic o_job_done_damaged,
    input logic i_cabac_busy,
    input logic [2:0] i_cabac_bins,
    input logic [nv_pkg::NUM_ERR_SRC-1:0] i_err_valid,
    input nv_pkg::err_event_t [nv_pkg::NUM_ERR_SRC-1:0] i_err,
    input logic [nv_pkg::AXI_ERR_QUEUES-1:0] i_axi_err_lost,
    input nv_pkg::job_t [nv_pkg::AXI_ERR_QUEUES-1:0] i_axi_err_lost_job,
    input logic [nv_pkg::MAX_JOBS-1:0] i_axi_err_busy
);
  import nv_pkg::*;
  import nv_axi_pkg::*;

  // nv_ctl's own events follow the units' error sources
  localparam int unsigned SRC_CTU_WATCHDOG = NUM_ERR_SRC;
  localparam int unsigned SRC_JOB_LIMIT = NUM_ERR_SRC + 1;
  localparam int unsigned SRC_SLICE_ORDER = NUM_ERR_SRC + 2;
  localparam int unsigned ERR_SOURCES = NUM_ERR_SRC + 3;
  localparam int unsigned COMP_DEPTH = 16;
  localparam int unsigned ERR_DEPTH = 64;
  localparam logic [7:0] DETAIL_JOB_LIMIT = 8'd2;

  localparam int unsigned IRQ_COMPLETION = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_ERROR_DROPPED = 2;
  localparam int unsigned IRQ_WATCHDOG = 4;
  localparam int unsigned IRQ_FATAL = 5;

  logic enable;
  logic [31:0] ctu_limit;
  logic [31:0] job_limit;
  logic commit;
  job_rec_t commit_rec;
  addr_t commit_context;
  logic [4:0] queue_count;
  logic queue_full;
  logic busy;
  logic comp_push;
  logic [8*32-1:0] comp_record;
  logic comp_full;
  logic comp_pop;
  logic comp_valid;
  logic [8*32-1:0] comp_head;
  logic [$clog2(COMP_DEPTH+1)-1:0] comp_count;
  logic err_pop;
  logic err_head_valid;
  logic [6*32-1:0] err_head;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count;
  logic err_recorded;
  logic [3:0] err_dropped;
  logic [4:0] dropped;
  err_add_t [MAX_JOBS-1:0] job_errors;
  logic [MAX_JOBS-1:0] job_bus;
  logic [MAX_JOBS-1:0] err_busy;
  logic [MAX_JOBS-1:0] events_in_flight;
  logic fatal;
  logic expire_valid;
  job_t expire_job;
  logic fe_active;
  job_t fe_current;
  stream_t [MAX_JOBS-1:0] slot_stream;
  tag_t [MAX_JOBS-1:0] slot_tag;
  poc_t [MAX_JOBS-1:0] slot_poc;
  logic watchdog_valid;
  err_event_t watchdog;
  logic order_valid;
  err_event_t order;
  logic [5:0] irq_set;

  // registers
  nv_ctl_regs #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
      .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
      .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_awword(i_s_axil_awaddr[LITE_ADDR_W-1:2]),
      .i_s_axil_wvalid(i_s_axil_wvalid),
      .o_s_axil_wready(o_s_axil_wready),
      .i_s_axil_wdata(i_s_axil_wdata),
      .o_s_axil_bvalid(o_s_axil_bvalid),
      .i_s_axil_bready(i_s_axil_bready),
      .o_s_axil_bresp(o_s_axil_bresp),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .i_s_axil_arword(i_s_axil_araddr[LITE_ADDR_W-1:2]),
      .o_s_axil_rvalid(o_s_axil_rvalid),
      .i_s_axil_rready(i_s_axil_rready),
      .o_s_axil_rdata(o_s_axil_rdata),
      .o_s_axil_rresp(o_s_axil_rresp),
      .o_irq(o_irq),
      .o_enable(enable),
      .o_ctu_limit(ctu_limit),
      .o_job_limit(job_limit),
      .o_commit(commit),
      .o_commit_rec(commit_rec),
      .o_commit_context(commit_context),
      .i_queue_count(queue_count),
      .i_queue_full(queue_full),
      .i_busy(busy),
      .i_comp_valid(comp_valid),
      .i_comp_head(comp_head),
      .i_comp_count(comp_count),
      .o_comp_pop(comp_pop),
      .i_err_valid(err_head_valid),
      .i_err_head(err_head),
      .i_err_count(err_count),
      .o_err_pop(err_pop),
      .i_irq_set(irq_set),
      .i_err_dropped(dropped),
      .i_perf_cycle(queue_count != '0),
      .i_perf_ctu(i_progress_valid && !i_progress.pic_end),
      .i_perf_bins(i_cabac_bins),
      .i_perf_cabac_busy(i_cabac_busy)
  );

  // job queue, dispatch, job limit and completion
  nv_ctl_jobs u_jobs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable),
      .i_job_limit(job_limit),
      .i_commit(commit),
      .i_commit_rec(commit_rec),
      .i_commit_context(commit_context),
      .o_count(queue_count),
      .o_full(queue_full),
      .o_busy(busy),
      .o_fe_job_valid(o_fe_job_valid),
      .i_fe_job_ready(i_fe_job_ready),
      .o_fe_job(o_fe_job),
      .o_hdr_job_valid(o_hdr_job_valid),
      .i_hdr_job_ready(i_hdr_job_ready),
      .o_hdr_job(o_hdr_job),
      .o_bounds_valid(o_bounds_valid),
      .o_bounds(o_bounds),
      .o_bounds_job(o_bounds_job),
      .o_kill_valid(o_kill_valid),
      .o_kill(o_kill),
      .o_expire_valid(expire_valid),
      .o_expire_job(expire_job),
      .i_progress_valid(i_progress_valid),
      .i_progress_job(i_progress.job),
      .i_progress_concealed(i_progress.concealed),
      .i_progress_pic_end(i_progress.pic_end),
      .i_pic_info_valid(i_pic_info_valid),
      .i_pic_info(i_pic_info),
      .i_hdr_poc_valid(i_hdr_poc_valid),
      .i_hdr_poc(i_hdr_poc),
      .i_pic_done_valid(i_pic_done_valid),
      .i_pic_done(i_pic_done),
      .i_err_add(job_errors),
      .i_err_busy(events_in_flight),
      .i_err_bus(job_bus),
      .o_job_done_valid(o_job_done_valid),
      .o_job_done(o_job_done),
      .o_job_done_damaged(o_job_done_damaged),
      .o_fe_active(fe_active),
      .o_fe_job_current(fe_current),
      .o_slot_stream(slot_stream),
      .o_slot_tag(slot_tag),
      .o_slot_poc(slot_poc),
      .o_comp_push(comp_push),
      .o_comp_record(comp_record),
      .i_comp_full(comp_full)
  );

  nv_ctl_recfifo #(
      .WIDTH(8 * 32),
      .DEPTH(COMP_DEPTH)
  ) u_completions (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(comp_push),
      .i_push_data(comp_record),
      .o_full(comp_full),
      .i_pop(comp_pop),
      .o_head_valid(comp_valid),
      .o_head(comp_head),
      .o_count(comp_count)
  );

  // CTU watchdog and concealment
  nv_ctl_sup u_sup (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ctu_limit(ctu_limit),
      .i_fe_active(fe_active),
      .i_fe_job(fe_current),
      .i_progress_valid(i_progress_valid),
      .i_progress_job(i_progress.job),
      .i_progress_addr(i_progress.addr_ts),
      .i_progress_pic_end(i_progress.pic_end),
      .i_fe_held(i_fe_held),
      .i_resid_err_valid(i_err_valid[ERR_SRC_RESID]),
      .i_resid_err_job(i_err[ERR_SRC_RESID].job),
      .i_conceal_query_valid(i_conceal_query_valid),
      .o_conceal_query_ready(o_conceal_query_ready),
      .i_conceal_query(i_conceal_query),
      .o_conceal_rsp_valid(o_conceal_rsp_valid),
      .o_conceal_rsp(o_conceal_rsp),
      .o_ctu_abort_valid(o_ctu_abort_valid),
      .o_ctu_abort(o_ctu_abort),
      .o_watchdog_valid(watchdog_valid),
      .o_watchdog(watchdog),
      .o_order_valid(order_valid),
      .o_order(order)
  );

  // error manager
  logic [ERR_SOURCES-1:0] event_valid;
  err_event_t [ERR_SOURCES-1:0] events;
  err_event_t job_limit_event;

  always_comb begin
    job_limit_event           = '0;
    job_limit_event.err_class = ERR_WATCHDOG;
    job_limit_event.detail    = DETAIL_JOB_LIMIT;
    job_limit_event.job       = expire_job;
  end

  always_comb begin
    event_valid = {order_valid, expire_valid, watchdog_valid, i_err_valid};
    events      = {order, job_limit_event, watchdog, i_err};
  end

  nv_ctl_err #(
      .SOURCES(ERR_SOURCES),
      .DEPTH(ERR_DEPTH),
      .LOST(AXI_ERR_QUEUES)
  ) u_err (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_event_valid(event_valid),
      .i_event(events),
      .i_lost(i_axi_err_lost),
      .i_lost_job(i_axi_err_lost_job),
      .i_slot_stream(slot_stream),
      .i_slot_tag(slot_tag),
      .i_slot_poc(slot_poc),
      .i_pop(err_pop),
      .o_head_valid(err_head_valid),
      .o_head(err_head),
      .o_count(err_count),
      .o_recorded(err_recorded),
      .o_dropped(err_dropped),
      .o_job_errors(job_errors),
      .o_job_bus(job_bus),
      .o_busy(err_busy),
      .o_fatal(fatal)
  );

  // events nv_axi could not queue count as dropped records
  assign dropped = 5'(err_dropped) + 5'($countones(i_axi_err_lost));
  assign events_in_flight = err_busy | i_axi_err_busy;

  // interrupt sources
  always_comb begin
    irq_set                    = '0;
    irq_set[IRQ_COMPLETION]    = comp_push && !comp_full;
    irq_set[IRQ_ERROR]         = err_recorded;
    irq_set[IRQ_ERROR_DROPPED] = dropped != '0;
    irq_set[IRQ_WATCHDOG]      = watchdog_valid || expire_valid;
    irq_set[IRQ_FATAL]         = fatal;
  end

`ifndef SYNTHESIS
  // the protection bits and partial strobes are ignored, but must be driven
  property p_aw_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_s_axil_awvalid |-> !$isunknown(
        {i_s_axil_awaddr, i_s_axil_awprot}
    );
  endproperty
  assert property (p_aw_known);

  property p_w_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_s_axil_wvalid |-> !$isunknown(
        i_s_axil_wstrb
    );
  endproperty
  assert property (p_w_known);

  property p_ar_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_s_axil_arvalid |-> !$isunknown(
        {i_s_axil_araddr, i_s_axil_arprot}
    );
  endproperty
  assert property (p_ar_known);

  property p_comp_room;
    @(posedge i_clk) disable iff (!i_rst_n) comp_push |-> !comp_full;
  endproperty
  assert property (p_comp_room);

  property p_ctl_sources_distinct;
    @(posedge i_clk) 1'b1 |-> (SRC_CTU_WATCHDOG < SRC_JOB_LIMIT && SRC_JOB_LIMIT < SRC_SLICE_ORDER);
  endproperty
  assert property (p_ctl_sources_distinct);
`endif

endmodule
