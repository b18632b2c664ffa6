module tb_nv_ctl;
  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam int unsigned NUM_STREAMS = 16;
  localparam int unsigned MAX_PIC_WIDTH = 4096;
  localparam int unsigned MAX_PIC_HEIGHT = 2176;
  localparam int unsigned MAX_BIT_DEPTH = 10;

  // register offsets
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_BUILD = 16'h0004;
  localparam logic [15:0] R_MAX_SIZE = 16'h0008;
  localparam logic [15:0] R_CTRL = 16'h0010;
  localparam logic [15:0] R_STATUS = 16'h0014;
  localparam logic [15:0] R_IRQ_STATUS = 16'h0018;
  localparam logic [15:0] R_IRQ_ENABLE = 16'h001C;
  localparam logic [15:0] R_CTU_LIMIT = 16'h0020;
  localparam logic [15:0] R_JOB_LIMIT = 16'h0024;
  localparam logic [15:0] R_ERR_DROPPED = 16'h0028;
  localparam logic [15:0] R_JOB_W0 = 16'h0100;
  localparam logic [15:0] R_JOB_COMMIT = 16'h0140;
  localparam logic [15:0] R_CTX_BASE = 16'h0200;
  localparam logic [15:0] R_COMP_W0 = 16'h0300;
  localparam logic [15:0] R_COMP_POP = 16'h0320;
  localparam logic [15:0] R_ERR_W0 = 16'h0400;
  localparam logic [15:0] R_ERR_POP = 16'h0420;
  localparam logic [15:0] R_PERF = 16'h0500;

  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_ERROR_DROPPED = 2;
  localparam int IRQ_COMMIT_REFUSED = 3;
  localparam int IRQ_WATCHDOG = 4;
  localparam int IRQ_FATAL = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  string test;
  longint unsigned cycle = 0;
  int unsigned failures = 0;
  int unsigned watchdog_cycles = 400000;
  int unsigned host_delay = 2;
  logic stop_stimulus = 1'b0;

  // DUT ports
  logic
      awvalid = 0,
      awready,
      wvalid = 0,
      wready,
      bvalid,
      bready = 0,
      arvalid = 0,
      arready,
      rvalid,
      rready = 0;
  logic [15:0] awaddr, araddr;
  logic [2:0] awprot = 0, arprot = 0;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb = 4'hF;
  logic [1:0] bresp, rresp;
  logic irq;
  logic fe_job_valid, fe_job_ready = 0, hdr_job_valid, hdr_job_ready = 0;
  job_start_t fe_job, hdr_job;
  logic kill_valid, ctu_abort_valid, bounds_valid;
  job_t kill, ctu_abort, bounds_job;
  job_bounds_t bounds;
  logic progress_valid = 0;
  ctu_progress_t progress = '0;
  logic fe_held = 0;
  logic conceal_query_valid = 0, conceal_query_ready;
  conceal_query_t conceal_query = '0;
  logic conceal_rsp_valid;
  conceal_rsp_t conceal_rsp;
  logic pic_info_valid = 0;
  pic_info_t pic_info = '0;
  logic hdr_poc_valid = 0;
  hdr_poc_t hdr_poc = '0;
  logic pic_done_valid = 0;
  job_t pic_done = '0;
  logic job_done_valid;
  job_t job_done;
  logic job_done_damaged;
  logic cabac_busy = 0;
  logic [2:0] cabac_bins = 0;
  logic [NUM_ERR_SRC-1:0] err_valid = '0;
  logic [AXI_ERR_QUEUES-1:0] axi_err_lost = '0;
  job_t [AXI_ERR_QUEUES-1:0] axi_err_lost_job = '0;
  logic [MAX_JOBS-1:0] axi_err_busy = '0;
  err_event_t [NUM_ERR_SRC-1:0] err = '0;

  nv_ctl #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
      .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
      .MAX_BIT_DEPTH(MAX_BIT_DEPTH)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_s_axil_awvalid(awvalid),
      .o_s_axil_awready(awready),
      .i_s_axil_awaddr(awaddr),
      .i_s_axil_awprot(awprot),
      .i_s_axil_wvalid(wvalid),
      .o_s_axil_wready(wready),
      .i_s_axil_wdata(wdata),
      .i_s_axil_wstrb(wstrb),
      .o_s_axil_bvalid(bvalid),
      .i_s_axil_bready(bready),
      .o_s_axil_bresp(bresp),
      .i_s_axil_arvalid(arvalid),
      .o_s_axil_arready(arready),
      .i_s_axil_araddr(araddr),
      .i_s_axil_arprot(arprot),
      .o_s_axil_rvalid(rvalid),
      .i_s_axil_rready(rready),
      .o_s_axil_rdata(rdata),
      .o_s_axil_rresp(rresp),
      .o_irq(irq),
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
      .i_fe_held(fe_held),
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

  task automatic fail(input string msg);
    failures++;
    $error("%0d: %s", cycle, msg);
  endtask

  task automatic check(input logic ok, input string msg);
    if (!ok) fail(msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $error("cycle watchdog expired");
      $display("TEST FAILED");
      $finish;
    end
  end

  // AXI4-Lite host: drives on the falling edge, the DUT samples on the rising edge
  task automatic host_write(input logic [15:0] addr, input logic [31:0] data,
                            output logic [1:0] resp, input logic [3:0] strb = 4'hF);
    fork
      begin
        @(negedge clk);
        repeat ($urandom_range(0, host_delay)) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        @(negedge clk);
        repeat ($urandom_range(0, host_delay)) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    repeat ($urandom_range(0, host_delay)) @(negedge clk);
    bready = 1'b1;
    while (!bvalid) @(negedge clk);
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic host_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    @(negedge clk);
    repeat ($urandom_range(0, host_delay)) @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    repeat ($urandom_range(0, host_delay)) @(negedge clk);
    rready = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    host_write(addr, data, resp);
    check(resp == 2'b00, $sformatf("write %04h: response %0d", addr, resp));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    host_read(addr, data, resp);
    check(resp == 2'b00, $sformatf("read %04h: response %0d", addr, resp));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    rd(addr, data);
    check((data & mask) == (value & mask), $sformatf(
          "%s (%04h): read %08h, expected %08h under %08h", what, addr, data, value, mask));
  endtask

  // register map of the specification
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } access_e;
  typedef struct {
    logic [15:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
    string           name;
  } reg_t;
  reg_t regs[$];

  task automatic build_map();
    regs.delete();
    regs.push_back('{R_ID, ACC_RO, 32'h4E56_0100, '1, "ID"});
    regs.push_back('{R_BUILD, ACC_RO, 32'(NUM_STREAMS) | (32'(MAX_BIT_DEPTH) << 8), '1, "BUILD"});
    regs.push_back('{R_MAX_SIZE, ACC_RO, 32'(MAX_PIC_WIDTH) | (32'(MAX_PIC_HEIGHT) << 16), '1,
                   "MAX_SIZE"});
    regs.push_back('{R_CTRL, ACC_RW, 0, 32'h1, "CTRL"});
    regs.push_back('{R_STATUS, ACC_RO, 0, '1, "STATUS"});
    regs.push_back('{R_IRQ_STATUS, ACC_W1C, 0, 32'h3F, "IRQ_STATUS"});
    regs.push_back('{R_IRQ_ENABLE, ACC_RW, 0, 32'h3F, "IRQ_ENABLE"});
    regs.push_back('{R_CTU_LIMIT, ACC_RW, 32'h0003_0D40, '1, "CTU_LIMIT"});
    regs.push_back('{R_JOB_LIMIT, ACC_RW, 32'h0400_0000, '1, "JOB_LIMIT"});
    regs.push_back('{R_ERR_DROPPED, ACC_RW, 0, '1, "ERR_DROPPED"});
    for (int i = 0; i < 16; i++)
      regs.push_back('{R_JOB_W0 + 16'(4 * i), ACC_RW, 0, '1, $sformatf("JOB_W%0d", i)});
    regs.push_back('{R_JOB_COMMIT, ACC_WO, 0, '1, "JOB_COMMIT"});
    for (int s = 0; s < NUM_STREAMS; s++) begin
      regs.push_back('{R_CTX_BASE + 16'(8 * s), ACC_RW, 0, '1, $sformatf("CTX_BASE_LO%0d", s)});
      regs.push_back('{R_CTX_BASE + 16'(8 * s + 4), ACC_RW, 0, 32'hFF,
                     $sformatf("CTX_BASE_HI%0d", s)});
    end
    for (int i = 0; i < 8; i++)
      regs.push_back('{R_COMP_W0 + 16'(4 * i), ACC_RO, 0, '1, $sformatf("COMP_W%0d", i)});
    regs.push_back('{R_COMP_POP, ACC_WO, 0, '1, "COMP_POP"});
    for (int i = 0; i < 6; i++)
      regs.push_back('{R_ERR_W0 + 16'(4 * i), ACC_RO, 0, '1, $sformatf("ERR_W%0d", i)});
    regs.push_back('{R_ERR_POP, ACC_WO, 0, '1, "ERR_POP"});
    for (int k = 0; k < 8; k++)
      regs.push_back('{R_PERF + 16'(4 * k), ACC_RW, 0, '1, $sformatf("PERF%0d", k)});
  endtask

  function automatic logic is_mapped(input logic [15:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return 1'b1;
    return 1'b0;
  endfunction

  // unit models
  typedef struct {
    logic [31:0]     w[16];
    addr_t           context_base;
    int              slot;
    logic            started;
    longint unsigned start_cycle;
    pic_info_t       info;
    logic            info_seen;
    int              errors;
    logic            bus;
    logic            done_damaged;
    int              concealed;
    logic            aborted;
  } job_m;

  job_m jobs[$];
  int unsigned fe_pops = 0;
  int unsigned hdr_pops = 0;
  int unsigned bounds_seen = 0;
  int unsigned job_done_seen = 0;
  int unsigned fe_accept = 100;
  int unsigned hdr_accept = 100;
  job_t kill_log[$];
  job_t abort_log[$];
  conceal_rsp_t conceal_log[$];
  logic [MAX_JOBS-1:0] slot_busy = '0;
  addr_t ctx_model[NUM_STREAMS];

  function automatic job_bounds_t expected_bounds(input job_m j);
    job_bounds_t b;
    logic [39:0] luma, chroma, mf, ctx, copy;
    int unsigned pitch, width, height;
    luma         = {j.w[4][7:0], j.w[3]};
    chroma       = {j.w[6][7:0], j.w[5]};
    mf           = {j.w[8][7:0], j.w[7]};
    pitch        = j.w[9][15:0];
    width        = j.w[10][15:0];
    height       = j.w[10][31:16];
    ctx          = {j.context_base[39:12], 12'd0};
    copy         = {j.w[12][7:0], j.w[11]};
    b.luma_lo    = luma;
    b.luma_hi    = luma + 40'(pitch * height);
    b.chroma_lo  = chroma;
    b.chroma_hi  = chroma + 40'(pitch * ((height + 1) / 2));
    b.ref_lo     = copy;
    b.ref_hi     = copy + 40'(j.w[13]) + 40'(j.w[14]);
    b.mf_lo      = mf;
    b.mf_hi      = mf + 40'(((width + 63) / 64) * ((height + 63) / 64) * 256);
    b.context_lo = ctx;
    b.context_hi = ctx + 40'h3_0000;
    return b;
  endfunction

  function automatic logic record_matches(input job_start_t s, input job_m j);
    return s.rec.stream == j.w[0][3:0] && s.rec.flags == j.w[0][15:8] && s.rec.tag == j.w[0][31:16]
           && s.rec.desc_addr == {j.w[2][7:0], j.w[1]} && s.rec.luma_base == {j.w[4][7:0], j.w[3]}
           && s.rec.chroma_base == {j.w[6][7:0], j.w[5]} && s.rec.mf_base == {j.w[8][7:0], j.w[7]}
           && s.rec.pitch == j.w[9][15:0] && s.rec.max_width == j.w[10][15:0]
           && s.rec.max_height == j.w[10][31:16] && s.rec.ref_base == {j.w[12][7:0], j.w[11]}
           && s.rec.ref_luma_size == j.w[13] && s.rec.ref_chroma_size == j.w[14] && s.context_base == {j.context_base[39:12], 12'd0};
  endfunction

  function automatic int job_of_slot(input job_t slot);
    for (int i = 0; i < jobs.size(); i++) begin
      if (jobs[i].started && jobs[i].slot == int'(slot)) return i;
    end
    return -1;
  endfunction

  // ready is chosen on the falling edge, so a transfer seen here happens on the next rising edge
  always @(negedge clk) begin
    if (rst_n) begin
      fe_job_ready  = $urandom_range(0, 99) < fe_accept;
      hdr_job_ready = $urandom_range(0, 99) < hdr_accept;
      if (fe_job_valid && fe_job_ready) begin
        if (fe_pops >= jobs.size()) begin
          fail("front-end record without a commit");
        end else begin
          if (!record_matches(fe_job, jobs[fe_pops]))
            fail($sformatf("front-end record %0d differs", fe_pops));
          if (slot_busy[fe_job.job]) fail($sformatf("slot %0d handed out twice", fe_job.job));
          slot_busy[fe_job.job]     = 1'b1;
          jobs[fe_pops].slot        = int'(fe_job.job);
          jobs[fe_pops].started     = 1'b1;
          jobs[fe_pops].start_cycle = cycle;
        end
        fe_pops++;
      end
      if (hdr_job_valid && hdr_job_ready) begin
        if (hdr_pops >= fe_pops) begin
          fail("header record ahead of the front end");
        end else if (!record_matches(
                hdr_job, jobs[hdr_pops]
            ) || int'(hdr_job.job) != jobs[hdr_pops].slot) begin
          fail($sformatf("header record %0d differs", hdr_pops));
        end
        hdr_pops++;
      end
      if (bounds_valid) begin
        if (bounds_seen >= jobs.size()) begin
          fail("bounds without a job");
        end else if (bounds != expected_bounds(jobs[bounds_seen])) begin
          fail($sformatf("bounds of job %0d differ", bounds_seen));
        end
        bounds_seen++;
      end
      if (job_done_valid) begin
        if (job_done_seen >= jobs.size() || int'(job_done) != jobs[job_done_seen].slot) begin
          fail($sformatf("job_done %0d out of order", job_done));
        end
        slot_busy[job_done] = 1'b0;
        if (job_done_seen < jobs.size()) jobs[job_done_seen].done_damaged = job_done_damaged;
        job_done_seen++;
      end
      if (kill_valid) begin
        kill_log.push_back(kill);
        $display("%0d: kill %0d", cycle, kill);
      end
      if (ctu_abort_valid) abort_log.push_back(ctu_abort);
      if (conceal_rsp_valid) conceal_log.push_back(conceal_rsp);
    end else begin
      fe_job_ready  = 1'b0;
      hdr_job_ready = 1'b0;
    end
  end

  // stimulus tasks
  task automatic commit_job(input int stream, input logic [15:0] tag, output logic refused);
    job_m j;
    logic [31:0] status;
    j.w[0]  = {tag, 8'($urandom_range(0, 1)), 4'd0, 4'(stream)};
    j.w[1]  = $urandom() & 32'hFFFF_FFE0;
    j.w[2]  = $urandom_range(0, 255);
    j.w[3]  = $urandom() & 32'hFFFF_FFC0;
    j.w[4]  = $urandom_range(0, 255);
    j.w[5]  = $urandom() & 32'hFFFF_FFC0;
    j.w[6]  = $urandom_range(0, 255);
    j.w[7]  = $urandom() & 32'hFFFF_FFC0;
    j.w[8]  = $urandom_range(0, 255);
    j.w[9]  = 32'($urandom_range(1, 1023) * 64);
    j.w[10] = {16'($urandom_range(16, 65535)), 16'($urandom_range(16, 65535))};
    j.w[11] = $urandom() & 32'hFFFF_FF00;
    j.w[12] = $urandom_range(0, 255);
    j.w[13] = $urandom() & 32'hFFFF_FF00;
    j.w[14] = $urandom();
    j.w[15] = $urandom();
    for (int i = 0; i < 16; i++) wr(R_JOB_W0 + 16'(4 * i), j.w[i]);
    j.context_base = ctx_model[stream];
    j.slot         = -1;
    j.started      = 1'b0;
    j.info         = '0;
    j.info_seen    = 1'b0;
    j.errors       = 0;
    j.bus          = 1'b0;
    j.done_damaged = 1'bx;
    j.concealed    = 0;
    j.aborted      = 1'b0;
    // the job may be dispatched before the status read returns
    jobs.push_back(j);
    wr(R_JOB_COMMIT, 32'h1);
    rd(R_STATUS, status);
    refused = status[25];
    if (refused) void'(jobs.pop_back());
  endtask

  task automatic pulse_pic_info(input int index, input done_status_e status);
    pic_info_t p;
    p.job                          = job_t'(jobs[index].slot);
    p.status                       = status;
    p.poc                          = $urandom();
    p.dpb_slot                     = slot_t'($urandom_range(0, 15));
    p.release_mask                 = 16'($urandom());
    p.pic_output_flag              = 1'($urandom());
    p.irap                         = 1'($urandom());
    p.no_output_of_prior_pics      = 1'($urandom());
    p.uses_damaged_ref             = $urandom_range(0, 3) == 0;
    p.conf_left                    = 16'($urandom());
    p.conf_right                   = 16'($urandom());
    p.conf_top                     = 16'($urandom());
    p.conf_bottom                  = 16'($urandom());
    p.max_num_reorder              = 4'($urandom());
    p.max_latency_increase_plus1   = $urandom();
    p.max_dec_pic_buffering_minus1 = 4'($urandom());
    jobs[index].info               = p;
    jobs[index].info_seen          = 1'b1;
    @(negedge clk);
    pic_info_valid = 1'b1;
    pic_info       = p;
    @(negedge clk);
    pic_info_valid = 1'b0;
  endtask

  task automatic pulse_pic_done(input int index);
    @(negedge clk);
    pic_done_valid = 1'b1;
    pic_done       = job_t'(jobs[index].slot);
    @(negedge clk);
    pic_done_valid = 1'b0;
  endtask

  task automatic pulse_progress(input int index, input int addr_ts, input logic concealed,
                                input logic pic_end);
    @(negedge clk);
    progress_valid     = 1'b1;
    progress.job       = job_t'(jobs[index].slot);
    progress.addr_ts   = ctb_addr_t'(addr_ts);
    progress.concealed = concealed;
    progress.pic_end   = pic_end;
    if (concealed && !pic_end) jobs[index].concealed++;
    @(negedge clk);
    progress_valid = 1'b0;
  endtask

  task automatic wait_started(input int index);
    int guard;
    guard = 0;
    while (!jobs[index].started && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    check(jobs[index].started, $sformatf("job %0d never started", index));
  endtask

  task automatic query(input int index, input int next_ts, input int size, input logic pic_end,
                       output conceal_rsp_t rsp);
    int prior;
    prior = conceal_log.size();
    @(negedge clk);
    conceal_query_valid     = 1'b1;
    conceal_query.job       = job_t'(jobs[index].slot);
    conceal_query.next_ts   = ctb_addr_t'(next_ts);
    conceal_query.size_ctbs = ctb_addr_t'(size);
    conceal_query.pic_end   = pic_end;
    while (!conceal_query_ready) @(negedge clk);
    @(negedge clk);
    conceal_query_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (conceal_log.size() != prior + 1) begin
      fail("no concealment answer");
      rsp = '0;
    end else begin
      rsp = conceal_log[prior];
    end
  endtask

  // error records expected in the FIFO
  typedef struct {logic [31:0] w[6];} err_rec_t;
  err_rec_t err_expect[$];

  task automatic raise_error(input int source, input int index, input err_class_e cls,
                             output err_event_t e);
    e.err_class  = cls;
    e.detail     = 8'($urandom());
    e.job        = job_t'(jobs[index].slot);
    e.slice_addr = ctb_addr_t'($urandom());
    e.ctb_addr   = ctb_addr_t'($urandom());
    e.nal_offset = $urandom();
    e.bit_offset = $urandom();
    jobs[index].errors++;
    if (cls == ERR_BUS) jobs[index].bus = 1'b1;
    @(negedge clk);
    err_valid[source] = 1'b1;
    err[source]       = e;
    @(negedge clk);
    err_valid[source] = 1'b0;
  endtask

  function automatic err_rec_t expected_error(input int source, input int index,
                                              input err_event_t e);
    err_rec_t r;
    r.w[0] = {8'(source), e.detail, 4'd0, jobs[index].w[0][3:0], 3'd0, 4'(e.err_class), 1'b1};
    r.w[1] = {16'd0, jobs[index].w[0][31:16]};
    r.w[2] = jobs[index].info_seen ? jobs[index].info.poc : 32'd0;
    r.w[3] = {e.ctb_addr, e.slice_addr};
    r.w[4] = e.nal_offset;
    r.w[5] = e.bit_offset;
    return r;
  endfunction

  task automatic pop_error(output err_rec_t r, output logic valid);
    for (int i = 0; i < 6; i++) rd(R_ERR_W0 + 16'(4 * i), r.w[i]);
    valid = r.w[0][0];
    wr(R_ERR_POP, 32'h1);
  endtask

  task automatic check_completion(input int index);
    logic [31:0] w[8];
    logic [31:0] expect_w[8];
    job_m j;
    pic_info_t p;
    done_status_e status;
    logic damaged;
    j = jobs[index];
    p = j.info_seen ? j.info : '0;
    status = j.aborted ? DONE_ABORTED : p.status;
    damaged = j.concealed != 0 || j.bus || p.uses_damaged_ref;
    expect_w[0] = {j.w[0][31:16], 8'd0, j.w[0][3:0], damaged, 2'(status), 1'b1};
    expect_w[1] = p.poc;
    expect_w[2] = {
      p.release_mask,
      p.max_dec_pic_buffering_minus1,
      p.max_num_reorder,
      1'b0,
      p.no_output_of_prior_pics,
      p.irap,
      p.pic_output_flag,
      p.dpb_slot
    };
    expect_w[3] = p.max_latency_increase_plus1;
    expect_w[4] = {p.conf_right, p.conf_left};
    expect_w[5] = {p.conf_bottom, p.conf_top};
    expect_w[6] = {16'(j.concealed), 16'(j.errors)};
    for (int i = 0; i < 8; i++) rd(R_COMP_W0 + 16'(4 * i), w[i]);
    // the damaged flag that goes back to nv_hdr's DPB is that of the record
    check(j.done_damaged === w[0][3], $sformatf(
          "completion of job %0d: o_job_done_damaged differs from the record", index));
    for (int i = 0; i < 7; i++) begin
      check(w[i] == expect_w[i], $sformatf(
            "completion of job %0d: W%0d %08h, expected %08h", index, i, w[i], expect_w[i]));
    end
    check(w[7] != 0 && longint'(w[7]) <= cycle - j.start_cycle, $sformatf(
          "completion of job %0d: W7 %0d cycles", index, w[7]));
    wr(R_COMP_POP, 32'h1);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(input int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles_low) @(negedge clk);
    jobs.delete();
    err_expect.delete();
    kill_log.delete();
    abort_log.delete();
    conceal_log.delete();
    fe_pops       = 0;
    hdr_pops      = 0;
    bounds_seen   = 0;
    job_done_seen = 0;
    slot_busy     = '0;
    for (int s = 0; s < NUM_STREAMS; s++) ctx_model[s] = '0;
    rst_n = 1'b1;
  endtask

  // no port takes a transfer and no output is valid while reset is held
  int unsigned reset_edges = 0;
  always @(negedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges >= 1) begin
      if (awready || wready || arready || bvalid || rvalid || fe_job_valid || hdr_job_valid || kill_valid
          || ctu_abort_valid || bounds_valid || conceal_query_ready || conceal_rsp_valid || job_done_valid || irq) begin
        fail("a valid or ready output is high during reset");
      end
    end
  end

  `include "tb_nv_ctl_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "regs";
    build_map();
    for (int s = 0; s < NUM_STREAMS; s++) ctx_model[s] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_test(test);
    wait_cycles(10);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
