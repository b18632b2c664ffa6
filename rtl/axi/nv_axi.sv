module nv_axi #(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned MAX_PIC_WIDTH = 4096,
    parameter int unsigned MAX_PIC_HEIGHT = 2176,
    parameter int unsigned MAX_BIT_DEPTH = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_m_axi_awvalid,
    input logic i_m_axi_awready,
    output logic [nv_axi_pkg::AXI_ID_W-1:0] o_m_axi_awid,
    output logic [nv_axi_pkg::AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [7:0] o_m_axi_awlen,
    output logic [2:0] o_m_axi_awsize,
    output logic [1:0] o_m_axi_awburst,
    output logic [3:0] o_m_axi_awcache,
    output logic [2:0] o_m_axi_awprot,
    output logic o_m_axi_wvalid,
    input logic i_m_axi_wready,
    output logic [nv_axi_pkg::AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [nv_axi_pkg::AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic o_m_axi_wlast,
    input logic i_m_axi_bvalid,
    output logic o_m_axi_bready,
    input logic [nv_axi_pkg::AXI_ID_W-1:0] i_m_axi_bid,
    input logic [1:0] i_m_axi_bresp,
    output logic o_m_axi_arvalid,
    input logic i_m_axi_arready,
    output logic [nv_axi_pkg::AXI_ID_W-1:0] o_m_axi_arid,
    output logic [nv_axi_pkg::AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [7:0] o_m_axi_arlen,
    output logic [2:0] o_m_axi_arsize,
    output logic [1:0] o_m_axi_arburst,
    output logic [3:0] o_m_axi_arcache,
    output logic [2:0] o_m_axi_arprot,
    input logic i_m_axi_rvalid,
    output logic o_m_axi_rready,
    input logic [nv_axi_pkg::AXI_ID_W-1:0] i_m_axi_rid,
    input logic [nv_axi_pkg::AXI_DATA_W-1:0] i_m_axi_rdata,
    input logic [1:0] i_m_axi_rresp,
    input logic i_m_axi_rlast,
    input logic i_bs_rd_req_valid,
    output logic o_bs_rd_req_ready,
    input nv_axi_pkg::mem_rd_req_t i_bs_rd_req,
    output logic o_bs_rd_data_valid,
    output nv_axi_pkg::mem_rd_data_t o_bs_rd_data,
    input logic i_desc_rd_req_valid,
    output logic o_desc_rd_req_ready,
    input nv_axi_pkg::mem_rd_req_t i_desc_rd_req,
    output logic o_desc_rd_data_valid,
    output nv_axi_pkg::mem_rd_data_t o_desc_rd_data,
    input logic i_ps_rd_req_valid,
    output logic o_ps_rd_req_ready,
    input nv_axi_pkg::mem_rd_req_t i_ps_rd_req,
    output logic o_ps_rd_data_valid,
    output nv_axi_pkg::mem_rd_data_t o_ps_rd_data,
    input logic i_mf_rd_req_valid,
    output logic o_mf_rd_req_ready,
    input nv_axi_pkg::mem_rd_req_t i_mf_rd_req,
    output logic o_mf_rd_data_valid,
    output nv_axi_pkg::mem_rd_data_t o_mf_rd_data,
    input logic i_ref_rd_req_valid,
    output logic o_ref_rd_req_ready,
    input nv_axi_pkg::mem_rd_req_t i_ref_rd_req,
    output logic o_ref_rd_data_valid,
    output nv_axi_pkg::mem_rd_data_t o_ref_rd_data,
    input logic i_pic_wr_req_valid,
    output logic o_pic_wr_req_ready,
    input nv_axi_pkg::mem_wr_req_t i_pic_wr_req,
    input logic i_pic_wr_data_valid,
    output logic o_pic_wr_data_ready,
    input nv_axi_pkg::mem_wr_data_t i_pic_wr_data,
    output logic o_pic_wr_rsp_valid,
    output nv_axi_pkg::mem_wr_rsp_t o_pic_wr_rsp,
    input logic i_mfw_wr_req_valid,
    output logic o_mfw_wr_req_ready,
    input nv_axi_pkg::mem_wr_req_t i_mfw_wr_req,
    input logic i_mfw_wr_data_valid,
    output logic o_mfw_wr_data_ready,
    input nv_axi_pkg::mem_wr_data_t i_mfw_wr_data,
    output logic o_mfw_wr_rsp_valid,
    output nv_axi_pkg::mem_wr_rsp_t o_mfw_wr_rsp,
    input logic i_psw_wr_req_valid,
    output logic o_psw_wr_req_ready,
    input nv_axi_pkg::mem_wr_req_t i_psw_wr_req,
    input logic i_psw_wr_data_valid,
    output logic o_psw_wr_data_ready,
    input nv_axi_pkg::mem_wr_data_t i_psw_wr_data,
    output logic o_psw_wr_rsp_valid,
    output nv_axi_pkg::mem_wr_rsp_t o_psw_wr_rsp,
    input logic i_bounds_valid,
    input nv_axi_pkg::job_bounds_t i_bounds,
    input nv_pkg::job_t i_bounds_job,
    output logic o_err_valid,
    output nv_pkg::err_event_t o_err,
    output logic [nv_pkg::AXI_ERR_QUEUES-1:0] o_err_lost,
    output nv_pkg::job_t [nv_pkg::AXI_ERR_QUEUES-1:0] o_err_lost_job,
    output logic [nv_pkg::MAX_JOBS-1:0] o_err_busy
);
  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam int unsigned RD_PORTS = 5;
  localparam int unsigned WR_PORTS = 3;
  localparam int unsigned ERR_SOURCES = AXI_ERR_QUEUES;
  localparam int unsigned ERR_DEPTH = 4;

  // read path
  logic [RD_PORTS-1:0] rd_req_valid;
  logic [RD_PORTS-1:0] rd_req_ready;
  mem_rd_req_t [RD_PORTS-1:0] rd_req;
  logic [RD_PORTS-1:0] rd_data_valid;
  mem_rd_data_t rd_data;
  axi_ax_t ar;
  axi_r_t r;
  logic rd_err_valid;
  err_event_t rd_err;

  assign rd_req_valid = {
    i_ref_rd_req_valid, i_mf_rd_req_valid, i_ps_rd_req_valid, i_desc_rd_req_valid, i_bs_rd_req_valid
  };
  assign rd_req = {i_ref_rd_req, i_mf_rd_req, i_ps_rd_req, i_desc_rd_req, i_bs_rd_req};
  assign {o_ref_rd_req_ready, o_mf_rd_req_ready, o_ps_rd_req_ready, o_desc_rd_req_ready, o_bs_rd_req_ready} = rd_req_ready;
  assign {o_ref_rd_data_valid, o_mf_rd_data_valid, o_ps_rd_data_valid, o_desc_rd_data_valid, o_bs_rd_data_valid} = rd_data_valid;
  assign o_bs_rd_data = rd_data;
  assign o_desc_rd_data = rd_data;
  assign o_ps_rd_data = rd_data;
  assign o_mf_rd_data = rd_data;
  assign o_ref_rd_data = rd_data;

  assign r.id = i_m_axi_rid;
  assign r.data = i_m_axi_rdata;
  assign r.resp = axi_resp_e'(i_m_axi_rresp);
  assign r.last = i_m_axi_rlast;

  nv_axi_rd #(
      .PORTS(RD_PORTS)
  ) u_rd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(rd_req_valid),
      .o_req_ready(rd_req_ready),
      .i_req(rd_req),
      .o_data_valid(rd_data_valid),
      .o_data(rd_data),
      .o_m_axi_arvalid(o_m_axi_arvalid),
      .i_m_axi_arready(i_m_axi_arready),
      .o_m_axi_ar(ar),
      .i_m_axi_rvalid(i_m_axi_rvalid),
      .o_m_axi_rready(o_m_axi_rready),
      .i_m_axi_r(r),
      .o_err_valid(rd_err_valid),
      .o_err(rd_err)
  );

  assign o_m_axi_arid    = ar.id;
  assign o_m_axi_araddr  = ar.addr;
  assign o_m_axi_arlen   = ar.len;
  assign o_m_axi_arsize  = ar.size;
  assign o_m_axi_arburst = ar.burst;
  assign o_m_axi_arcache = ar.cache;
  assign o_m_axi_arprot  = ar.prot;

  // write path
  logic [WR_PORTS-1:0] wr_req_valid;
  logic [WR_PORTS-1:0] wr_req_ready;
  mem_wr_req_t [WR_PORTS-1:0] wr_req;
  logic [WR_PORTS-1:0] wr_data_valid;
  logic [WR_PORTS-1:0] wr_data_ready;
  mem_wr_data_t [WR_PORTS-1:0] wr_data;
  logic [WR_PORTS-1:0] wr_rsp_valid;
  mem_wr_rsp_t [WR_PORTS-1:0] wr_rsp;
  axi_ax_t aw;
  axi_w_t w;
  axi_b_t b;
  logic drop_err_valid;
  err_event_t drop_err;
  logic b_err_valid;
  err_event_t b_err;

  assign wr_req_valid = {i_psw_wr_req_valid, i_mfw_wr_req_valid, i_pic_wr_req_valid};
  assign wr_req = {i_psw_wr_req, i_mfw_wr_req, i_pic_wr_req};
  assign wr_data_valid = {i_psw_wr_data_valid, i_mfw_wr_data_valid, i_pic_wr_data_valid};
  assign wr_data = {i_psw_wr_data, i_mfw_wr_data, i_pic_wr_data};
  assign {o_psw_wr_req_ready, o_mfw_wr_req_ready, o_pic_wr_req_ready} = wr_req_ready;
  assign {o_psw_wr_data_ready, o_mfw_wr_data_ready, o_pic_wr_data_ready} = wr_data_ready;
  assign {o_psw_wr_rsp_valid, o_mfw_wr_rsp_valid, o_pic_wr_rsp_valid} = wr_rsp_valid;
  assign o_pic_wr_rsp = wr_rsp[0];
  assign o_mfw_wr_rsp = wr_rsp[1];
  assign o_psw_wr_rsp = wr_rsp[2];

  assign b.id = i_m_axi_bid;
  assign b.resp = axi_resp_e'(i_m_axi_bresp);

  nv_axi_wr #(
      .PORTS(WR_PORTS)
  ) u_wr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(wr_req_valid),
      .o_req_ready(wr_req_ready),
      .i_req(wr_req),
      .i_data_valid(wr_data_valid),
      .o_data_ready(wr_data_ready),
      .i_data(wr_data),
      .o_rsp_valid(wr_rsp_valid),
      .o_rsp(wr_rsp),
      .i_bounds_valid(i_bounds_valid),
      .i_bounds(i_bounds),
      .i_bounds_job(i_bounds_job),
      .o_m_axi_awvalid(o_m_axi_awvalid),
      .i_m_axi_awready(i_m_axi_awready),
      .o_m_axi_aw(aw),
      .o_m_axi_wvalid(o_m_axi_wvalid),
      .i_m_axi_wready(i_m_axi_wready),
      .o_m_axi_w(w),
      .i_m_axi_bvalid(i_m_axi_bvalid),
      .o_m_axi_bready(o_m_axi_bready),
      .i_m_axi_b(b),
      .o_drop_err_valid(drop_err_valid),
      .o_drop_err(drop_err),
      .o_b_err_valid(b_err_valid),
      .o_b_err(b_err)
  );

  assign o_m_axi_awid    = aw.id;
  assign o_m_axi_awaddr  = aw.addr;
  assign o_m_axi_awlen   = aw.len;
  assign o_m_axi_awsize  = aw.size;
  assign o_m_axi_awburst = aw.burst;
  assign o_m_axi_awcache = aw.cache;
  assign o_m_axi_awprot  = aw.prot;
  assign o_m_axi_wdata   = w.data;
  assign o_m_axi_wstrb   = w.strb;
  assign o_m_axi_wlast   = w.last;

  // error events: read responses, dropped writes, write responses
  logic [ERR_SOURCES-1:0] src_valid;
  err_event_t [ERR_SOURCES-1:0] src_event;
  logic [ERR_SOURCES-1:0] queued_valid;
  logic [ERR_SOURCES-1:0] queued_pop;
  err_event_t [ERR_SOURCES-1:0] queued;
  logic [$clog2(ERR_SOURCES)-1:0] last_src_r;
  logic [$clog2(ERR_SOURCES)-1:0] last_src_nxt;

  assign src_valid = {b_err_valid, drop_err_valid, rd_err_valid};
  assign src_event = {b_err, drop_err, rd_err};

  // an event that meets a full queue is counted as dropped, as a record that meets a full error FIFO is
  logic [ERR_SOURCES-1:0] lost;
  logic [MAX_JOBS-1:0] held[ERR_SOURCES];

  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err
    logic push_ready;
    logic [$clog2(ERR_DEPTH+1)-1:0] count;
    logic [$clog2(ERR_DEPTH+1)-1:0] fill;
    job_t [ERR_DEPTH-1:0] held_job_r;
    job_t [ERR_DEPTH-1:0] held_job_nxt;

    assign lost[s] = src_valid[s] && !push_ready;

    // jobs of the queued events, oldest first
    always_comb begin
      held_job_nxt = held_job_r;
      fill         = count;
      if (queued_pop[s]) begin
        held_job_nxt = {job_t'(0), held_job_r[ERR_DEPTH-1:1]};
        fill         = count - 1'b1;
      end
      for (int i = 0; i < ERR_DEPTH; i++) begin
        if (src_valid[s] && push_ready && int'(fill) == i) begin
          held_job_nxt[i] = src_event[s].job;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      held_job_r <= held_job_nxt;
    end

    always_comb begin
      held[s] = '0;
      for (int i = 0; i < ERR_DEPTH; i++) begin
        if (int'(count) > i) begin
          held[s][held_job_r[i]] = 1'b1;
        end
      end
    end

    nv_fifo #(
        .WIDTH($bits(err_event_t)),
        .DEPTH(ERR_DEPTH)
    ) u_queue (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_push_valid(src_valid[s]),
        .o_push_ready(push_ready),
        .i_push_data(src_event[s]),
        .o_pop_valid(queued_valid[s]),
        .i_pop_ready(queued_pop[s]),
        .o_pop_data(queued[s]),
        .o_count(count)
    );
  end

  always_comb begin
    queued_pop   = '0;
    last_src_nxt = last_src_r;
    for (int pass = 0; pass < 2; pass++) begin
      for (int s = 0; s < ERR_SOURCES; s++) begin
        if (queued_pop == '0 && queued_valid[s] && ((pass == 0) == (s > int'(last_src_r)))) begin
          queued_pop[s] = 1'b1;
          last_src_nxt  = ($clog2(ERR_SOURCES))'(s);
        end
      end
    end
  end

  logic err_valid_r;
  err_event_t err_r;
  logic [ERR_SOURCES-1:0] err_lost_r;
  job_t [ERR_SOURCES-1:0] err_lost_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_src_r  <= '0;
      err_valid_r <= 1'b0;
      err_lost_r  <= '0;
    end else begin
      last_src_r  <= last_src_nxt;
      err_valid_r <= queued_pop != '0;
      err_lost_r  <= lost;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < ERR_SOURCES; s++) begin
      err_lost_job_r[s] <= src_event[s].job;
    end
  end

  err_event_t picked;
  always_comb begin
    picked = queued[0];
    for (int s = 1; s < ERR_SOURCES; s++) begin
      if (queued_pop[s]) begin
        picked = queued[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (queued_pop != '0) begin
      err_r <= picked;
    end
  end

  // jobs with an event raised and not yet handed to nv_ctl, a cycle late. A unit's finish of a job follows
  // the response that raised its last event here by at least two cycles, so the flag is up before nv_ctl can
  // complete the job.
  logic [MAX_JOBS-1:0] busy_nxt;
  logic [MAX_JOBS-1:0] busy_r;

  always_comb begin
    busy_nxt = '0;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      busy_nxt = busy_nxt | held[s];
      if (src_valid[s]) begin
        busy_nxt[src_event[s].job] = 1'b1;
      end
    end
    if (err_valid_r) begin
      busy_nxt[err_r.job] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  assign o_err_valid    = err_valid_r;
  assign o_err          = err_r;
  assign o_err_lost     = err_lost_r;
  assign o_err_lost_job = err_lost_job_r;
  assign o_err_busy     = busy_r;

`ifndef SYNTHESIS
  // the build parameters stay within the limits the packages are sized for
  property p_build_limits;
    @(posedge i_clk) NUM_STREAMS <= MAX_STREAMS && MAX_PIC_WIDTH <= MAX_WIDTH && MAX_PIC_HEIGHT <= MAX_HEIGHT
                     && MAX_BIT_DEPTH <= SAMPLE_W;
  endproperty
  assert property (p_build_limits);

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_m_axi_arvalid && !i_m_axi_arready) |=> (o_m_axi_arvalid && $stable(
        ar
    ));
  endproperty
  assert property (p_ar_stable);

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_m_axi_awvalid && !i_m_axi_awready) |=> (o_m_axi_awvalid && $stable(
        aw
    ));
  endproperty
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_m_axi_wvalid && !i_m_axi_wready) |=> (o_m_axi_wvalid && $stable(
        w
    ));
  endproperty
  assert property (p_w_stable);

  property p_rready;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> o_m_axi_rready;
  endproperty
  assert property (p_rready);

  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err_check
    property p_lost_when_full;
      @(posedge i_clk) disable iff (!i_rst_n) lost[s] |-> int'(g_err[s].count) == ERR_DEPTH;
    endproperty
    assert property (p_lost_when_full);

    property p_count_bound;
      @(posedge i_clk) disable iff (!i_rst_n) int'(g_err[s].count) <= ERR_DEPTH;
    endproperty
    assert property (p_count_bound);
  end
`endif

endmodule
