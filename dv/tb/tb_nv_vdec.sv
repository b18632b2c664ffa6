module tb_nv_vdec #(
  parameter int unsigned NUM_STREAMS    = 16,
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH  = 10
);

  import tb_nv_pkg::*;

  localparam real CTU_CYCLES_TARGET = 2300.0;
  localparam real BINS_PER_CYCLE_TARGET = 1.0;
  localparam int unsigned WATCHDOG_HANDLED = 20000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 400000;
  string test_name = "regs";
  real perf_ctus = 0.0;
  int unsigned local_errors = 0;

  // AXI4-Lite
  logic        s_awvalid;
  logic        s_awready;
  logic [15:0] s_awaddr;
  logic [2:0]  s_awprot;
  logic        s_wvalid;
  logic        s_wready;
  logic [31:0] s_wdata;
  logic [3:0]  s_wstrb;
  logic        s_bvalid;
  logic        s_bready;
  logic [1:0]  s_bresp;
  logic        s_arvalid;
  logic        s_arready;
  logic [15:0] s_araddr;
  logic [2:0]  s_arprot;
  logic        s_rvalid;
  logic        s_rready;
  logic [31:0] s_rdata;
  logic [1:0]  s_rresp;
  logic        o_irq;

  // AXI4 master
  logic         m_awvalid;
  logic         m_awready;
  logic [3:0]   m_awid;
  logic [39:0]  m_awaddr;
  logic [7:0]   m_awlen;
  logic [2:0]   m_awsize;
  logic [1:0]   m_awburst;
  logic [3:0]   m_awcache;
  logic [2:0]   m_awprot;
  logic         m_wvalid;
  logic         m_wready;
  logic [255:0] m_wdata;
  logic [31:0]  m_wstrb;
  logic         m_wlast;
  logic         m_bvalid;
  logic         m_bready;
  logic [3:0]   m_bid;
  logic [1:0]   m_bresp;
  logic         m_arvalid;
  logic         m_arready;
  logic [3:0]   m_arid;
  logic [39:0]  m_araddr;
  logic [7:0]   m_arlen;
  logic [2:0]   m_arsize;
  logic [1:0]   m_arburst;
  logic [3:0]   m_arcache;
  logic [2:0]   m_arprot;
  logic         m_rvalid;
  logic         m_rready;
  logic [3:0]   m_rid;
  logic [255:0] m_rdata;
  logic [1:0]   m_rresp;
  logic         m_rlast;

  always #5 i_clk = ~i_clk;

  always @(posedge i_clk) cycle <= cycle + 1;

  nv_vdec #(
    .NUM_STREAMS   (NUM_STREAMS),
    .MAX_PIC_WIDTH (MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH (MAX_BIT_DEPTH)
  ) u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_s_axil_awvalid (s_awvalid),
    .o_s_axil_awready (s_awready),
    .i_s_axil_awaddr  (s_awaddr),
    .i_s_axil_awprot  (s_awprot),
    .i_s_axil_wvalid  (s_wvalid),
    .o_s_axil_wready  (s_wready),
    .i_s_axil_wdata   (s_wdata),
    .i_s_axil_wstrb   (s_wstrb),
    .o_s_axil_bvalid  (s_bvalid),
    .i_s_axil_bready  (s_bready),
    .o_s_axil_bresp   (s_bresp),
    .i_s_axil_arvalid (s_arvalid),
    .o_s_axil_arready (s_arready),
    .i_s_axil_araddr  (s_araddr),
    .i_s_axil_arprot  (s_arprot),
    .o_s_axil_rvalid  (s_rvalid),
    .i_s_axil_rready  (s_rready),
    .o_s_axil_rdata   (s_rdata),
    .o_s_axil_rresp   (s_rresp),
    .o_irq            (o_irq),
    .o_m_axi_awvalid  (m_awvalid),
    .i_m_axi_awready  (m_awready),
    .o_m_axi_awid     (m_awid),
    .o_m_axi_awaddr   (m_awaddr),
    .o_m_axi_awlen    (m_awlen),
    .o_m_axi_awsize   (m_awsize),
    .o_m_axi_awburst  (m_awburst),
    .o_m_axi_awcache  (m_awcache),
    .o_m_axi_awprot   (m_awprot),
    .o_m_axi_wvalid   (m_wvalid),
    .i_m_axi_wready   (m_wready),
    .o_m_axi_wdata    (m_wdata),
    .o_m_axi_wstrb    (m_wstrb),
    .o_m_axi_wlast    (m_wlast),
    .i_m_axi_bvalid   (m_bvalid),
    .o_m_axi_bready   (m_bready),
    .i_m_axi_bid      (m_bid),
    .i_m_axi_bresp    (m_bresp),
    .o_m_axi_arvalid  (m_arvalid),
    .i_m_axi_arready  (m_arready),
    .o_m_axi_arid     (m_arid),
    .o_m_axi_araddr   (m_araddr),
    .o_m_axi_arlen    (m_arlen),
    .o_m_axi_arsize   (m_arsize),
    .o_m_axi_arburst  (m_arburst),
    .o_m_axi_arcache  (m_arcache),
    .o_m_axi_arprot   (m_arprot),
    .i_m_axi_rvalid   (m_rvalid),
    .o_m_axi_rready   (m_rready),
    .i_m_axi_rid      (m_rid),
    .i_m_axi_rdata    (m_rdata),
    .i_m_axi_rresp    (m_rresp),
    .i_m_axi_rlast    (m_rlast)
  );

  tb_axil_host u_host (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .o_awvalid (s_awvalid),
    .i_awready (s_awready),
    .o_awaddr  (s_awaddr),
    .o_awprot  (s_awprot),
    .o_wvalid  (s_wvalid),
    .i_wready  (s_wready),
    .o_wdata   (s_wdata),
    .o_wstrb   (s_wstrb),
    .i_bvalid  (s_bvalid),
    .o_bready  (s_bready),
    .i_bresp   (s_bresp),
    .o_arvalid (s_arvalid),
    .i_arready (s_arready),
    .o_araddr  (s_araddr),
    .o_arprot  (s_arprot),
    .i_rvalid  (s_rvalid),
    .o_rready  (s_rready),
    .i_rdata   (s_rdata),
    .i_rresp   (s_rresp)
  );

  tb_axi_mem u_mem (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_awvalid (m_awvalid),
    .o_awready (m_awready),
    .i_awid    (m_awid),
    .i_awaddr  (m_awaddr),
    .i_awlen   (m_awlen),
    .i_awsize  (m_awsize),
    .i_awburst (m_awburst),
    .i_awcache (m_awcache),
    .i_awprot  (m_awprot),
    .i_wvalid  (m_wvalid),
    .o_wready  (m_wready),
    .i_wdata   (m_wdata),
    .i_wstrb   (m_wstrb),
    .i_wlast   (m_wlast),
    .o_bvalid  (m_bvalid),
    .i_bready  (m_bready),
    .o_bid     (m_bid),
    .o_bresp   (m_bresp),
    .i_arvalid (m_arvalid),
    .o_arready (m_arready),
    .i_arid    (m_arid),
    .i_araddr  (m_araddr),
    .i_arlen   (m_arlen),
    .i_arsize  (m_arsize),
    .i_arburst (m_arburst),
    .i_arcache (m_arcache),
    .i_arprot  (m_arprot),
    .o_rvalid  (m_rvalid),
    .i_rready  (m_rready),
    .o_rid     (m_rid),
    .o_rdata   (m_rdata),
    .o_rresp   (m_rresp),
    .o_rlast   (m_rlast)
  );

  tb_job_queue #(
    .NUM_STREAMS(NUM_STREAMS)
  ) u_jobs (
    .i_clk(i_clk)
  );

  tb_nv_vdec_cover #(
    .NUM_STREAMS(NUM_STREAMS)
  ) u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_awvalid         (s_awvalid),
    .i_awready         (s_awready),
    .i_awaddr          (s_awaddr),
    .i_wvalid          (s_wvalid),
    .i_wready          (s_wready),
    .i_wdata           (s_wdata),
    .i_arvalid         (s_arvalid),
    .i_arready         (s_arready),
    .i_araddr          (s_araddr),
    .i_rvalid          (s_rvalid),
    .i_rready          (s_rready),
    .i_rdata           (s_rdata),
    .i_m_arvalid       (m_arvalid),
    .i_m_arready       (m_arready),
    .i_m_arid          (m_arid),
    .i_m_araddr        (m_araddr),
    .i_m_arlen         (m_arlen),
    .i_m_rvalid        (m_rvalid),
    .i_m_rready        (m_rready),
    .i_m_rid           (m_rid),
    .i_m_rdata         (m_rdata),
    .i_m_rresp         (m_rresp),
    .i_m_rlast         (m_rlast),
    .i_nv12_pictures   (u_jobs.nv12_pictures),
    .i_p010_pictures   (u_jobs.p010_pictures),
    .i_cropped_pictures(u_jobs.cropped_pictures)
  );

  // cycle watchdog
  always @(posedge i_clk) begin
    if (cycle == max_cycles) begin
      $error("watchdog: test %s still running after %0d cycles", test_name, max_cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  // outputs of both buses are quiet in reset, from the second reset cycle on
  logic reset_seen = 1'b0;
  always @(posedge i_clk) begin
    if (!i_rst_n && reset_seen &&
        (s_awready || s_wready || s_arready || s_bvalid || s_rvalid || o_irq || m_bready))
      fail("a ready, valid or o_irq output is high during reset");
    reset_seen <= !i_rst_n;
  end

  function automatic void fail(input string text);
    local_errors++;
    $error("%s", text);
  endfunction

  function automatic int unsigned total_errors();
    return local_errors + u_host.errors + u_mem.errors + u_jobs.errors;
  endfunction

  task automatic reset_dut(input int unsigned cycles); /*verilator no_inline_task*/
    i_rst_n <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
  endtask

  // register helpers
  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data); /*verilator no_inline_task*/
    u_jobs.reg_write(addr, data);
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data); /*verilator no_inline_task*/
    u_jobs.reg_read(addr, data);
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value, input logic [31:0] mask,
                            input string what); /*verilator no_inline_task*/
    logic [31:0] data;
    read_reg(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("%s: register %h reads %h, expected %h (mask %h)", what, addr, data, value, mask));
  endtask

  task automatic wait_cycles(input int unsigned count); /*verilator no_inline_task*/
    repeat (count) @(posedge i_clk);
  endtask

  // register map
  typedef enum int { RO, RW, W1C, WO } access_e;

  typedef struct {
    logic [15:0] addr;
    string       name;
    access_e     access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  reg_t regs [$];

  function automatic void add_reg(input logic [15:0] addr, input string name, input access_e access,
                                  input logic [31:0] reset, input logic [31:0] mask);
    reg_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    regs.push_back(entry);
  endfunction

  // mask: bits that hold a written value; the rest read as 0, except ERR_DROPPED whose width is the design's
  function automatic void build_regmap();
    regs.delete();
    add_reg(REG_ID, "ID", RO, ID_VALUE, '1);
    add_reg(REG_BUILD, "BUILD", RO, {16'd0, 4'd0, 4'(MAX_BIT_DEPTH), 8'(NUM_STREAMS)}, '1);
    add_reg(REG_MAX_SIZE, "MAX_SIZE", RO, {16'(MAX_PIC_HEIGHT), 16'(MAX_PIC_WIDTH)}, '1);
    add_reg(REG_CTRL, "CTRL", RW, 32'd0, 32'h1);
    add_reg(REG_STATUS, "STATUS", RO, 32'd0, '1);
    add_reg(REG_IRQ_STATUS, "IRQ_STATUS", W1C, 32'd0, IRQ_ALL);
    add_reg(REG_IRQ_ENABLE, "IRQ_ENABLE", RW, 32'd0, IRQ_ALL);
    add_reg(REG_CTU_LIMIT, "CTU_LIMIT", RW, CTU_LIMIT_RESET, '1);
    add_reg(REG_JOB_LIMIT, "JOB_LIMIT", RW, JOB_LIMIT_RESET, '1);
    add_reg(REG_ERR_DROPPED, "ERR_DROPPED", RW, 32'd0, 32'h0000_ffff);
    for (int i = 0; i < (u_jobs.full_job_record ? 16 : 12); i++)
      add_reg(REG_JOB_W0 + 16'(4 * i), $sformatf("JOB_W%0d", i), RW, 32'd0, '1);
    add_reg(REG_JOB_COMMIT, "JOB_COMMIT", WO, 32'd0, '1);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      add_reg(REG_CTX_BASE + 16'(8 * s), $sformatf("CTX_BASE_LO[%0d]", s), RW, 32'd0, '1);
      add_reg(REG_CTX_BASE + 16'(8 * s + 4), $sformatf("CTX_BASE_HI[%0d]", s), RW, 32'd0, 32'h0000_00ff);
    end
    for (int i = 0; i < 8; i++) add_reg(REG_COMP_W0 + 16'(4 * i), $sformatf("COMP_W%0d", i), RO, 32'd0, '1);
    add_reg(REG_COMP_POP, "COMP_POP", WO, 32'd0, '1);
    for (int i = 0; i < 6; i++) add_reg(REG_ERR_W0 + 16'(4 * i), $sformatf("ERR_W%0d", i), RO, 32'd0, '1);
    add_reg(REG_ERR_POP, "ERR_POP", WO, 32'd0, '1);
    for (int i = 0; i < 8; i++)
      add_reg(REG_PERF_CYCLES + 16'(4 * i), $sformatf("PERF_%0d_%s", i / 2, i % 2 ? "HI" : "LO"), RW, 32'd0, '1);
  endfunction

  task automatic check_reset_values(input string what); /*verilator no_inline_task*/
    foreach (regs[i]) expect_reg(regs[i].addr, regs[i].reset, '1, {what, " ", regs[i].name});
  endtask

  // jobs whose first descriptor read is answered with DECERR
  localparam longint unsigned FAULT_DESC = DESC_REGION + 64'h0800_0000;

  task automatic submit_bus_error_job(input int unsigned stream, output int unsigned index); /*verilator no_inline_task*/
    host_job_t job;
    job.clip = 32'hffff;
    job.unit = 0;
    job.tag = u_jobs.next_tag;
    u_jobs.next_tag = (u_jobs.next_tag + 1) & 32'hffff;
    job.stream = stream;
    job.flags = 0;
    job.desc = FAULT_DESC + longint'(job.tag) * 32;
    job.luma = PIC_REGION + 64'h0f00_0000;
    job.chroma = job.luma + 64'h1_0000;
    job.mf = job.luma + 64'h2_0000;
    job.pitch = 64;
    job.max_width = 64;
    job.max_height = 64;
    job.expect_status = DONE_NO_PICTURE;
    job.expect_clean = 1'b0;
    job.done_cycle = 0;
    u_jobs.submit_raw(job, index);
  endtask

  task automatic arm_bus_faults(); /*verilator no_inline_task*/
    u_mem.add_fault(FAULT_DESC, FAULT_DESC + 64'h0100_0000, 2'(RESP_DECERR), 1'b1, 1'b1, 1'b0);
  endtask

  task automatic drain(input longint unsigned budget, input bit keep_errors); /*verilator no_inline_task*/
    longint unsigned start = cycle;
    int unsigned got;
    while (u_jobs.pending.size() > 0 && cycle - start < budget) begin
      u_jobs.service(keep_errors, got);
      if (got == 0) wait_cycles(16);
    end
    if (u_jobs.pending.size() > 0)
      fail($sformatf("%0d jobs did not complete within %0d cycles", u_jobs.pending.size(), budget));
  endtask

  // the first error record of each job must be its BUS record
  task automatic check_bus_records(input int unsigned first_job, input int unsigned count); /*verilator no_inline_task*/
    foreach (u_jobs.jobs[j]) begin
      bit found = 1'b0;
      if (j < first_job || j >= first_job + count) continue;
      foreach (u_jobs.error_log[i]) begin
        if (!found && u_jobs.error_log[i].tag == u_jobs.jobs[j].tag) begin
          found = 1'b1;
          if (u_jobs.error_log[i].err_class != ERR_BUS || u_jobs.error_log[i].stream != u_jobs.jobs[j].stream)
            fail($sformatf("tag %h: first error record class %s stream %0d, expected BUS on stream %0d",
                           u_jobs.jobs[j].tag, class_name(u_jobs.error_log[i].err_class),
                           u_jobs.error_log[i].stream, u_jobs.jobs[j].stream));
        end
      end
      if (!found) fail($sformatf("tag %h: no error record for its descriptor DECERR", u_jobs.jobs[j].tag));
    end
  endtask

  // control tests

  task automatic test_regs(); /*verilator no_inline_task*/
    logic [31:0] data;
    logic [1:0] resp;
    build_regmap();
    check_reset_values("reset value of");
    foreach (regs[i]) begin
      case (regs[i].access)
        RW: begin
          logic [31:0] pattern_a = 32'ha5c3_9617 ^ {regs[i].addr, regs[i].addr};
          logic [31:0] pattern_b = ~pattern_a;
          // ERR_DROPPED compares its low half only; CTRL is exercised below
          logic [31:0] compare = regs[i].name == "ERR_DROPPED" ? regs[i].mask : '1;
          bit perf_hi = regs[i].addr >= REG_PERF_CYCLES && regs[i].addr[2];
          if (regs[i].name == "CTRL") continue;
          write_reg(regs[i].addr, pattern_a);
          if (perf_hi) read_reg(regs[i].addr - 16'd4, data);
          expect_reg(regs[i].addr, pattern_a & regs[i].mask, compare, {"RW pattern a of ", regs[i].name});
          write_reg(regs[i].addr, pattern_b);
          if (perf_hi) read_reg(regs[i].addr - 16'd4, data);
          expect_reg(regs[i].addr, pattern_b & regs[i].mask, compare, {"RW pattern b of ", regs[i].name});
          write_reg(regs[i].addr, regs[i].reset);
          if (perf_hi) read_reg(regs[i].addr - 16'd4, data);
          expect_reg(regs[i].addr, regs[i].reset, compare, {"RW restore of ", regs[i].name});
        end
        RO: begin
          write_reg(regs[i].addr, ~regs[i].reset);
          expect_reg(regs[i].addr, regs[i].reset, '1, {"RO write ignored by ", regs[i].name});
        end
        W1C: begin
          write_reg(regs[i].addr, '1);
          expect_reg(regs[i].addr, 32'd0, '1, {"W1C of an idle ", regs[i].name});
        end
        WO: begin
          if (regs[i].name != "JOB_COMMIT") begin
            write_reg(regs[i].addr, 32'd1);
            expect_reg(REG_STATUS, 32'd0, '1, {"pop of an empty FIFO through ", regs[i].name});
          end
          expect_reg(regs[i].addr, 32'd0, '1, {"WO read of ", regs[i].name});
        end
        default: ;
      endcase
    end

    // enable with an empty queue changes no status
    write_reg(REG_CTRL, 32'hffff_ffff);
    expect_reg(REG_CTRL, 32'h1, '1, "CTRL after a write of all ones");
    wait_cycles(20);
    expect_reg(REG_STATUS, 32'd0, '1, "STATUS of an idle enabled decoder");
    expect_reg(REG_PERF_CYCLES, 32'd0, '1, "PERF_CYCLES_LO without jobs");
    write_reg(REG_CTRL, 32'h0);
    expect_reg(REG_CTRL, 32'h0, '1, "CTRL.ENABLE clear");

    // both halves of a 64-bit counter
    write_reg(REG_PERF_BINS + 16'd4, 32'h0000_0012);
    write_reg(REG_PERF_BINS, 32'h3456_789a);
    read_reg(REG_PERF_BINS, data);
    if (data != 32'h3456_789a) fail($sformatf("PERF_BINS_LO reads %h", data));
    read_reg(REG_PERF_BINS + 16'd4, data);
    if (data != 32'h0000_0012) fail($sformatf("PERF_BINS_HI after LO reads %h", data));
    write_reg(REG_PERF_BINS, 32'd0);
    write_reg(REG_PERF_BINS + 16'd4, 32'd0);

    // wstrb other than all ones is a full write
    u_host.write_strobe(REG_JOB_W0 + 16'd4, 32'hdead_beef, 4'b0001, resp);
    if (resp != 0) fail($sformatf("write with WSTRB 0001 answered %0d", resp));
    expect_reg(REG_JOB_W0 + 16'd4, 32'hdead_beef, '1, "write with WSTRB 0001");
    write_reg(REG_JOB_W0 + 16'd4, 32'd0);
  endtask

  task automatic test_unmapped(); /*verilator no_inline_task*/
    logic [15:0] holes [$];
    logic [31:0] data;
    logic [1:0] resp;
    holes = '{16'h000C, 16'h002C, 16'h0030, 16'h00FC, 16'h0144, 16'h01FC,
              16'h0300 - 16'h4, 16'h0324, 16'h0340, 16'h03FC, 16'h0418, 16'h0424, 16'h0520, 16'h0600,
              16'h1000, 16'h8000, 16'hFFFC};
    if (NUM_STREAMS < 16) begin
      holes.push_back(REG_CTX_BASE + 16'(8 * NUM_STREAMS));
      holes.push_back(REG_CTX_BASE + 16'(8 * NUM_STREAMS + 4));
    end
    holes.push_back(16'h0280);
    holes.push_back(16'h0284);
    write_reg(REG_CTU_LIMIT, 32'h0000_1234);
    write_reg(REG_JOB_W0, 32'h0000_0101);
    foreach (holes[i]) begin
      u_host.read(holes[i], data, resp);
      if (resp != 2'(RESP_SLVERR)) fail($sformatf("read of unmapped %h answered %0d, expected SLVERR", holes[i], resp));
      if (data != 0) fail($sformatf("read of unmapped %h returned %h, expected 0", holes[i], data));
      u_host.write(holes[i], 32'hffff_ffff, resp);
      if (resp != 2'(RESP_SLVERR)) fail($sformatf("write of unmapped %h answered %0d, expected SLVERR", holes[i], resp));
    end
    expect_reg(REG_CTU_LIMIT, 32'h0000_1234, '1, "CTU_LIMIT after unmapped writes");
    expect_reg(REG_JOB_W0, 32'h0000_0101, '1, "JOB_W0 after unmapped writes");
    expect_reg(REG_CTRL, 32'h0, '1, "CTRL after unmapped writes");
    expect_reg(REG_STATUS, 32'h0, '1, "STATUS after unmapped writes");
    expect_reg(REG_IRQ_ENABLE, 32'h0, '1, "IRQ_ENABLE after unmapped writes");
    expect_reg(REG_ERR_DROPPED, 32'h0, '1, "ERR_DROPPED after unmapped writes");
  endtask

  typedef struct {
    logic [15:0] raddr;
    logic [15:0] waddr;
    logic [31:0] old_value;
    logic [31:0] new_value;
  } same_cycle_t;

  task automatic test_same_cycle(); /*verilator no_inline_task*/
    logic [31:0] rdata;
    logic [1:0] rresp;
    logic [1:0] bresp;
    bit same;
    same_cycle_t cases [$];
    cases.push_back('{REG_CTU_LIMIT, REG_CTU_LIMIT, 32'h0000_4321, 32'h0000_8765});
    cases.push_back('{REG_IRQ_ENABLE, REG_IRQ_ENABLE, 32'h0000_0015, 32'h0000_002a});
    cases.push_back('{REG_JOB_W0 + 16'd12, REG_JOB_W0 + 16'd12, 32'h1357_9bdf, 32'h2468_ace0});
    cases.push_back('{REG_JOB_LIMIT, REG_CTU_LIMIT, 32'h0000_9999, 32'h0000_7777});
    foreach (cases[i]) begin
      write_reg(cases[i].raddr, cases[i].old_value);
      u_host.read_write(cases[i].raddr, cases[i].waddr, cases[i].new_value, rdata, rresp, bresp, same);
      if (!same) fail($sformatf("read %h and write %h were not taken in the same cycle", cases[i].raddr,
                                cases[i].waddr));
      if (rresp != 0 || bresp != 0) fail($sformatf("same-cycle access answered %0d and %0d", rresp, bresp));
      if (rdata != cases[i].old_value)
        fail($sformatf("same-cycle read of %h returned %h, expected the value before the write %h", cases[i].raddr,
                       rdata, cases[i].old_value));
      expect_reg(cases[i].waddr, cases[i].new_value, '1, "register after a same-cycle write");
    end
    // read of one register and write of an unmapped one
    u_host.read_write(REG_ID, 16'h0030, 32'h1, rdata, rresp, bresp, same);
    if (rdata != ID_VALUE || rresp != 0 || bresp != 2'(RESP_SLVERR))
      fail($sformatf("ID read beside an unmapped write: %h %0d %0d", rdata, rresp, bresp));
  endtask

  task automatic test_queue_full(); /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] irq;
    int unsigned index;
    u_jobs.setup_streams();
    arm_bus_faults();
    for (int i = 0; i < JOB_QUEUE_DEPTH; i++) begin
      submit_bus_error_job(i % NUM_STREAMS, index);
      read_reg(REG_STATUS, status);
      if (status[4:0] != 5'(i + 1) || status[ST_REFUSED])
        fail($sformatf("STATUS %h after commit %0d with ENABLE clear", status, i + 1));
    end
    read_reg(REG_STATUS, status);
    if (!status[ST_QUEUE_FULL]) fail($sformatf("STATUS %h: queue full not set with 16 jobs", status));
    submit_bus_error_job(0, index);
    void'(u_jobs.pending.pop_back());
    read_reg(REG_STATUS, status);
    if (status[4:0] != 5'd16 || !status[ST_REFUSED] || !status[ST_QUEUE_FULL])
      fail($sformatf("STATUS %h after the 17th commit, expected 16 jobs, full and refused", status));
    read_reg(REG_IRQ_STATUS, irq);
    if (irq != (32'd1 << IRQ_COMMIT_REFUSED)) fail($sformatf("IRQ_STATUS %h after a refused commit", irq));
    if (o_irq) fail("o_irq high with IRQ_ENABLE clear");
    write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_COMMIT_REFUSED);
    expect_reg(REG_IRQ_STATUS, 32'd0, 32'd1 << IRQ_COMMIT_REFUSED, "COMMIT_REFUSED after W1C");
    write_reg(REG_CTRL, 32'h1);
    drain(400000, 1'b0);
    check_bus_records(0, JOB_QUEUE_DEPTH);
    foreach (u_jobs.error_log[i]) begin
      if (u_jobs.error_log[i].tag == u_jobs.jobs[JOB_QUEUE_DEPTH].tag)
        fail("an error record carries the tag of the refused job");
    end
    submit_bus_error_job(1, index);
    read_reg(REG_STATUS, status);
    if (status[ST_REFUSED]) fail($sformatf("STATUS %h: refused still set after an accepted commit", status));
    drain(100000, 1'b0);
  endtask

  task automatic test_irq(); /*verilator no_inline_task*/
    logic [31:0] irq;
    int unsigned index;
    u_jobs.setup_streams();
    arm_bus_faults();
    write_reg(REG_CTRL, 32'h1);
    submit_bus_error_job(2, index);
    begin
      int unsigned waited = 0;
      logic [31:0] status;
      read_reg(REG_STATUS, status);
      while (status[12:8] == 0 && waited < 20000) begin
        if (o_irq) fail("o_irq high with IRQ_ENABLE clear");
        wait_cycles(20);
        waited += 20;
        read_reg(REG_STATUS, status);
      end
      if (status[12:8] == 0) fail("no completion for the DECERR job");
    end
    read_reg(REG_IRQ_STATUS, irq);
    if (!irq[IRQ_COMPLETION] || !irq[IRQ_ERROR])
      fail($sformatf("IRQ_STATUS %h after a completion with an error record", irq));
    wait_cycles(4);
    if (o_irq) fail("o_irq high with IRQ_ENABLE clear");
    write_reg(REG_IRQ_ENABLE, 32'd1 << IRQ_COMPLETION);
    wait_cycles(3);
    if (!o_irq) fail("o_irq low with COMPLETION pending and enabled");
    write_reg(REG_IRQ_STATUS, 32'd0);
    wait_cycles(3);
    if (!o_irq) fail("a write of zeros to IRQ_STATUS cleared the interrupt");
    write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_ERROR);
    expect_reg(REG_IRQ_STATUS, 32'd1 << IRQ_COMPLETION, IRQ_ALL, "IRQ_STATUS after W1C of ERROR");
    wait_cycles(3);
    if (!o_irq) fail("o_irq dropped although COMPLETION is still pending");
    write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_COMPLETION);
    wait_cycles(3);
    if (o_irq) fail("o_irq high after W1C of the only enabled bit");
    expect_reg(REG_IRQ_STATUS, 32'd0, IRQ_ALL, "IRQ_STATUS after W1C");
    drain(20000, 1'b0);
    check_bus_records(0, 1);

    // commit refusal raises its own bit
    write_reg(REG_CTRL, 32'h0);
    write_reg(REG_IRQ_ENABLE, 32'd1 << IRQ_COMMIT_REFUSED);
    for (int i = 0; i <= JOB_QUEUE_DEPTH; i++) submit_bus_error_job(3, index);
    void'(u_jobs.pending.pop_back());
    wait_cycles(3);
    if (!o_irq) fail("o_irq low after a refused commit with COMMIT_REFUSED enabled");
    write_reg(REG_IRQ_ENABLE, 32'd0);
    wait_cycles(3);
    if (o_irq) fail("o_irq high after IRQ_ENABLE was cleared");
    write_reg(REG_IRQ_STATUS, IRQ_ALL);
    write_reg(REG_CTRL, 32'h1);
    drain(400000, 1'b0);
    expect_reg(REG_IRQ_STATUS, (32'd1 << IRQ_COMPLETION) | (32'd1 << IRQ_ERROR), IRQ_ALL,
               "IRQ_STATUS after 16 more DECERR jobs");
  endtask

  // the completion records count every error of their job; the FIFO keeps 64 and counts the rest
  task automatic test_err_fifo_full(); /*verilator no_inline_task*/
    int unsigned index;
    int unsigned jobs_total = 80;
    int unsigned committed = 0;
    int unsigned reported = 0;
    logic [31:0] status;
    logic [31:0] dropped;
    logic [31:0] irq;
    longint unsigned start = cycle;
    u_jobs.setup_streams();
    arm_bus_faults();
    write_reg(REG_CTRL, 32'h1);
    while ((committed < jobs_total || u_jobs.pending.size() > 0) && cycle - start < 2000000) begin
      int unsigned got;
      while (committed < jobs_total && u_jobs.pending.size() < JOB_QUEUE_DEPTH) begin
        submit_bus_error_job(committed % NUM_STREAMS, index);
        committed++;
      end
      u_jobs.service(1'b1, got);
      if (got == 0) wait_cycles(16);
    end
    if (u_jobs.pending.size() > 0) fail("DECERR jobs did not all complete");
    foreach (u_jobs.completions[i]) reported += u_jobs.completions[i].errors;
    if (reported < jobs_total) fail($sformatf("completion records count %0d errors for %0d DECERR jobs", reported,
                                              jobs_total));
    read_reg(REG_STATUS, status);
    read_reg(REG_ERR_DROPPED, dropped);
    read_reg(REG_IRQ_STATUS, irq);
    if (status[22:16] != 7'(ERR_FIFO_DEPTH))
      fail($sformatf("STATUS %h: %0d error records held, expected %0d", status, status[22:16], ERR_FIFO_DEPTH));
    if (dropped != reported - ERR_FIFO_DEPTH)
      fail($sformatf("ERR_DROPPED %0d, expected %0d of %0d records", dropped, reported - ERR_FIFO_DEPTH, reported));
    if (!irq[IRQ_ERROR_DROPPED]) fail($sformatf("IRQ_STATUS %h: ERROR_DROPPED not set", irq));
    // the oldest records are kept, in job order
    for (int i = 0; i < ERR_FIFO_DEPTH; i++) begin
      err_rec_t rec;
      u_jobs.read_error(rec);
      u_jobs.error_log.push_back(rec);
    end
    expect_reg(REG_ERR_W0, 32'd0, 32'h1, "ERR_W0 valid of an empty FIFO");
    expect_reg(REG_STATUS, 32'd0, 32'h007f_0000, "error records held after popping all");
    // each unit works through the jobs in order, but neighbouring jobs meet in different units, so records
    // are in job order per source unit only
    begin
      int last_job[int unsigned];
      foreach (u_jobs.error_log[i]) begin
        int job_index = -1;
        int unsigned source = u_jobs.error_log[i].source;
        foreach (u_jobs.jobs[j]) if (u_jobs.jobs[j].tag == u_jobs.error_log[i].tag) job_index = j;
        if (job_index < 0) fail($sformatf("error record with unknown tag %h", u_jobs.error_log[i].tag));
        else if (last_job.exists(source) && job_index < last_job[source])
          fail($sformatf("error record of tag %h from source %0d out of job order", u_jobs.error_log[i].tag, source));
        else last_job[source] = job_index;
      end
    end
    if (u_jobs.error_log.size() > 0 && u_jobs.error_log[0].tag != u_jobs.jobs[0].tag)
      fail("the first error record is not the first job's");
    check_bus_records(0, 16);
    write_reg(REG_ERR_DROPPED, 32'd0);
    expect_reg(REG_ERR_DROPPED, 32'd0, '1, "ERR_DROPPED after a write of 0");
  endtask

  // damaged clips decoded with no error record popped until the end: the FIFO holds the model's 64 oldest records
  // and counts the rest, and decoding never waits for room. The clips are listed so that every record up to the
  // 65th comes from the header parser, whose records follow job order
  task automatic test_err_fifo_damage(); /*verilator no_inline_task*/
    longint unsigned budget = 20000000;
    int unsigned clips [$];
    model_err_t model_order [$];
    int unsigned model_clip [$];
    int unsigned counted = 0;
    logic [31:0] status;
    logic [31:0] dropped;
    logic [31:0] irq;
    void'($value$plusargs("budget=%d", budget));
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    load_clip_list(clips);
    u_jobs.keep_errors = 1'b1;
    u_jobs.run_clips(clips, 1'b0, budget);
    foreach (clips[k]) begin
      foreach (u_jobs.model_errs[clips[k]][m]) begin
        model_order.push_back(u_jobs.model_errs[clips[k]][m]);
        model_clip.push_back(clips[k]);
      end
    end
    if (model_order.size() <= ERR_FIFO_DEPTH) begin
      fail($sformatf("the clips raise %0d errors in the model, too few to fill the FIFO", model_order.size()));
      return;
    end

    // counts
    foreach (u_jobs.completions[i]) counted += u_jobs.completions[i].errors;
    if (counted != model_order.size())
      fail($sformatf("completion records count %0d errors, the model raises %0d", counted, model_order.size()));
    foreach (u_jobs.jobs[j]) begin
      int unsigned c = u_jobs.jobs[j].clip;
      int unsigned unit = u_jobs.jobs[j].unit;
      int unsigned expected = 0;
      foreach (u_jobs.model_errs[c][m])
        if (u_jobs.model_errs[c][m].nal_offset >= u_jobs.au_first[c][unit] &&
            u_jobs.model_errs[c][m].nal_offset < u_jobs.au_last[c][unit]) expected++;
      foreach (u_jobs.completions[i])
        if (u_jobs.completions[i].tag == u_jobs.jobs[j].tag && u_jobs.completions[i].errors != expected)
          fail($sformatf("%s unit %0d (tag %h): completion counts %0d errors, the model raises %0d",
                         u_jobs.clip_name[c], unit, u_jobs.jobs[j].tag, u_jobs.completions[i].errors, expected));
    end
    read_reg(REG_STATUS, status);
    read_reg(REG_ERR_DROPPED, dropped);
    read_reg(REG_IRQ_STATUS, irq);
    if (status[22:16] != 7'(ERR_FIFO_DEPTH))
      fail($sformatf("STATUS %h: %0d error records held, expected %0d", status, status[22:16], ERR_FIFO_DEPTH));
    if (dropped != model_order.size() - ERR_FIFO_DEPTH)
      fail($sformatf("ERR_DROPPED %0d, expected %0d of the model's %0d records", dropped,
                     model_order.size() - ERR_FIFO_DEPTH, model_order.size()));
    if (!irq[IRQ_ERROR_DROPPED]) fail($sformatf("IRQ_STATUS %h: ERROR_DROPPED not set", irq));

    // the held records, oldest first, field by field
    for (int i = 0; i < ERR_FIFO_DEPTH; i++) begin
      err_rec_t rec;
      model_err_t want = model_order[i];
      int job;
      int unsigned c = model_clip[i];
      u_jobs.read_error(rec);
      job = u_jobs.job_of_tag(rec.tag);
      if (job < 0 || u_jobs.jobs[job].clip != c || rec.stream != u_jobs.jobs[job].stream ||
          rec.err_class != want.err_class || rec.poc != want.poc || rec.slice_addr != want.slice_addr ||
          rec.ctu_addr != want.ctu_addr || u_jobs.stream_offset(c, job, rec.nal_offset) != want.nal_offset ||
          rec.bit_offset != want.bit_offset)
        fail($sformatf("held record %0d: class %s stream %0d tag %h POC %0d slice %0d CTU %0d NAL %0d bit %0d; %s",
                       i, class_name(rec.err_class), rec.stream, rec.tag, rec.poc, rec.slice_addr, rec.ctu_addr,
                       job < 0 ? rec.nal_offset : u_jobs.stream_offset(c, job, rec.nal_offset), rec.bit_offset,
                       $sformatf("the model's record %0d is %s of %s (stream %0d) POC %0d slice %0d CTU %0d NAL %0d bit %0d",
                                 i, class_name(want.err_class), u_jobs.clip_name[c], u_jobs.clip_stream[c], want.poc,
                                 want.slice_addr, want.ctu_addr, want.nal_offset, want.bit_offset)));
    end
    expect_reg(REG_STATUS, 32'd0, 32'h007f_0000, "error records held after popping all");
  endtask

  // an access unit of parameter sets only, then an SPS larger than the job's buffers
  task automatic test_params_only(); /*verilator no_inline_task*/
    int unsigned c;
    int unsigned index;
    int unsigned vcl;
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("intra8_200x120", 0, 1'b0, c);
    vcl = u_jobs.first_vcl(c, 0);
    u_jobs.submit(c, 0, u_jobs.au_first[c][0], vcl, 32'h1, DONE_NO_PICTURE, 1'b1, index);
    drain(200000, 1'b0);
    if (u_jobs.error_log.size() != 0) fail("error records for a job of clean parameter sets");

    // a picture wider than the job's buffers is refused
    u_jobs.clip_coded_width[c] = 64;
    u_jobs.clip_coded_height[c] = 64;
    u_jobs.clip_stream[c] = 1;
    u_jobs.submit(c, 0, u_jobs.au_first[c][0], u_jobs.au_last[c][0], 32'h1, DONE_NO_PICTURE, 1'b0, index);
    drain(400000, 1'b0);
    begin
      bit found = 1'b0;
      foreach (u_jobs.error_log[i]) begin
        if (u_jobs.error_log[i].tag == u_jobs.jobs[index].tag && u_jobs.error_log[i].err_class == ERR_UNSUPPORTED &&
            u_jobs.error_log[i].stream == 1) found = 1'b1;
      end
      if (!found) fail("no UNSUPPORTED record for a 200x120 SPS in 64x64 buffers");
    end
  endtask

  // a build without 10-bit datapaths refuses a Main 10 stream
  task automatic test_unsupported_depth(); /*verilator no_inline_task*/
    int unsigned c;
    int unsigned index;
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("intra10_64x64", 0, 1'b0, c);
    u_jobs.submit(c, 0, u_jobs.au_first[c][0], u_jobs.au_last[c][0], 32'h1,
                  MAX_BIT_DEPTH < 10 ? DONE_NO_PICTURE : DONE_DECODED, MAX_BIT_DEPTH >= 10, index);
    drain(400000, 1'b0);
    if (MAX_BIT_DEPTH < 10) begin
      bit found = 1'b0;
      foreach (u_jobs.error_log[i])
        if (u_jobs.error_log[i].err_class == ERR_UNSUPPORTED && u_jobs.error_log[i].tag == u_jobs.jobs[index].tag)
          found = 1'b1;
      if (!found) fail("no UNSUPPORTED record for a 10-bit stream in an 8-bit build");
    end
  endtask

  task automatic test_job_limit(); /*verilator no_inline_task*/
    int unsigned c;
    int unsigned index;
    logic [31:0] irq;
    longint unsigned limit = 1500;
    u_jobs.setup_streams();
    write_reg(REG_JOB_LIMIT, 32'(limit));
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("intra8_200x120", 0, 1'b0, c);
    u_jobs.submit(c, 0, u_jobs.au_first[c][0], u_jobs.au_last[c][0], 32'h1, DONE_ABORTED, 1'b0, index);
    // the record must be in the FIFO within 20,000 cycles of the expiry; the concealed rest of the picture may
    // take longer to complete
    begin
      bit found = 1'b0;
      while (!found && cycle - u_jobs.jobs[index].commit_cycle < limit + WATCHDOG_HANDLED) begin
        logic [31:0] status;
        read_reg(REG_STATUS, status);
        if (status[22:16] != 0) begin
          err_rec_t rec;
          u_jobs.read_error(rec);
          u_jobs.error_log.push_back(rec);
          if (rec.err_class == ERR_WATCHDOG && rec.tag == u_jobs.jobs[index].tag && rec.source == SRC_JOB_LIMIT)
            found = 1'b1;
        end
      end
      if (!found)
        fail($sformatf("no WATCHDOG record from the job limit (source 12) within %0d cycles of the expiry",
                       WATCHDOG_HANDLED));
    end
    drain(400000, 1'b0);
    foreach (u_jobs.completions[i]) begin
      if (u_jobs.completions[i].tag == u_jobs.jobs[index].tag && u_jobs.completions[i].cycles < limit)
        fail($sformatf("COMP_W7 of the expired job is %0d cycles, below the limit of %0d",
                       u_jobs.completions[i].cycles, limit));
    end
    read_reg(REG_IRQ_STATUS, irq);
    if (!irq[IRQ_WATCHDOG]) fail($sformatf("IRQ_STATUS %h: WATCHDOG not set", irq));
  endtask

  // reset in mid-traffic, then a register read and a job commit in the first cycle after it
  task automatic test_reset_traffic(input bit random_start); /*verilator no_inline_task*/
    int unsigned c;
    int unsigned index;
    logic [31:0] rdata;
    logic [1:0] rresp;
    logic [1:0] bresp;
    bit same;
    longint unsigned wait_start;
    longint unsigned first_edge;
    build_regmap();
    if (random_start) check_reset_values("after reset from a random state,");
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("intra8_200x120", 0, 1'b0, c);
    for (int unsigned unit = 0; unit < u_jobs.au_first[c].size(); unit++)
      u_jobs.submit(c, unit, u_jobs.au_first[c][unit], u_jobs.au_last[c][unit], 32'(unit == 0), DONE_DECODED, 1'b1,
                    index);
    wait_start = cycle;
    while ((u_mem.read_beats < 1 || u_mem.outstanding_reads() == 0) && cycle - wait_start < 50000) wait_cycles(1);
    if (u_mem.outstanding_reads() == 0) fail("no memory traffic to reset in the middle of");
    $display("[%0d] reset with %0d reads outstanding", cycle, u_mem.outstanding_reads());

    // reset alone; the jobs and the windows of their buffers are gone
    i_rst_n <= 1'b0;
    wait_cycles(8);
    u_jobs.pending.delete();
    foreach (u_jobs.jobs[j]) u_mem.remove_windows(j);
    // descriptor at address 0 for the all-zero job record committed below
    u_mem.poke64(0, FAULT_DESC);
    u_mem.poke32(8, 32);
    u_mem.poke32(12, 1);
    u_mem.poke64(16, 0);
    arm_bus_faults();
    i_rst_n <= 1'b1;
    first_edge = u_host.edges;
    u_host.read_write(REG_ID, REG_JOB_COMMIT, 32'd1, rdata, rresp, bresp, same);
    if (u_host.ar_edge != u_host.aw_edge || !same)
      fail("the register read and the commit were not taken in the same cycle");
    if (rresp != 0 || bresp != 0 || rdata != ID_VALUE)
      fail($sformatf("first-cycle accesses: ID %h resp %0d, commit resp %0d", rdata, rresp, bresp));
    if (u_host.ar_edge != first_edge + 1)
      fail($sformatf("the first-cycle read was taken %0d cycles after reset ended", u_host.ar_edge - first_edge));
    expect_reg(REG_STATUS, 32'd1, 32'h031f, "STATUS after a commit in the first cycle after reset");
    expect_reg(REG_CTRL, 32'd0, '1, "CTRL after reset");
    expect_reg(REG_IRQ_STATUS, 32'd0, '1, "IRQ_STATUS after reset");
    expect_reg(REG_COMP_W0, 32'd0, '1, "COMP_W0 after reset");
    expect_reg(REG_ERR_W0, 32'd0, '1, "ERR_W0 after reset");
    expect_reg(REG_CTX_BASE, 32'd0, '1, "CTX_BASE_LO[0] after reset");
    expect_reg(REG_PERF_CYCLES + 16'd4, 32'd0, '1, "PERF_CYCLES_HI after reset");

    // the zero record runs: stream 0, tag 0, descriptor at 0 pointing at DECERR data
    begin
      host_job_t job;
      job.clip = 32'hffff;
      job.tag = 0;
      job.stream = 0;
      job.expect_status = DONE_NO_PICTURE;
      job.expect_clean = 1'b0;
      job.commit_cycle = cycle;
      index = u_jobs.jobs.size();
      u_jobs.jobs.push_back(job);
      u_jobs.pending.push_back(index);
    end
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    drain(100000, 1'b0);
  endtask

  // decode tests and figures

  task automatic load_clip_list(output int unsigned clips [$]); /*verilator no_inline_task*/
    string list;
    string name;
    int unsigned c;
    int unsigned stream = 0;
    clips.delete();
    if (!$value$plusargs("clips=%s", list)) begin
      fail("no +clips= list");
      return;
    end
    name = "";
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (name.len() > 0) begin
          u_jobs.load_clip(name, stream % NUM_STREAMS, 1'b1, c);
          clips.push_back(c);
          stream++;
        end
        name = "";
      end else begin
        name = {name, string'(list[i])};
      end
    end
  endtask

  task automatic test_decode(output int unsigned clips [$]); /*verilator no_inline_task*/
    longint unsigned budget = 20000000;
    void'($value$plusargs("budget=%d", budget));
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    load_clip_list(clips);
    u_jobs.run_clips(clips, $test$plusargs("interleave"), budget);
    if (u_jobs.total_pictures != 0 && u_mem.copy_bursts_checked == 0)
      fail($sformatf("%0d pictures decoded, but no burst of their reference copies was checked", u_jobs.total_pictures));
    if (u_jobs.damage == "" && u_jobs.model_dir == "") begin
      foreach (u_jobs.error_log[i]) fail($sformatf("error record of class %s for a clean clip",
                                                   class_name(u_jobs.error_log[i].err_class)));
    end
    begin
      logic [31:0] dropped;
      read_reg(REG_ERR_DROPPED, dropped);
      if (dropped != 0) fail($sformatf("ERR_DROPPED %0d, the error counts cannot be checked", dropped));
      else u_jobs.check_error_counts();
    end
  endtask

  // damaged streams one after another, each after a reset, for the damage campaign; a line of +list= holds the
  // stream's name and its JOB_LIMIT
  task automatic test_campaign(); /*verilator no_inline_task*/
    string list_path;
    string line;
    int fd;
    longint unsigned budget_per_job = 0;
    if (!$value$plusargs("list=%s", list_path)) begin
      fail("no +list= file");
      return;
    end
    fd = $fopen(list_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", list_path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      string name;
      int unsigned limit;
      int unsigned c;
      int unsigned clips [$];
      int unsigned errors_before = total_errors();
      logic [31:0] dropped;
      if ($sscanf(line, "%s %d", name, limit) != 2) begin
        if (line.len() > 1) fail($sformatf("%s: line not understood: %s", list_path, line));
        continue;
      end
      reset_dut(10);
      u_jobs.forget_pending();
      u_jobs.setup_streams();
      write_reg(REG_JOB_LIMIT, limit);
      write_reg(REG_CTRL, 32'h1);
      $display("campaign stream %s begins at cycle %0d, JOB_LIMIT %0d, first tag %h", name, cycle, limit,
               16'(u_jobs.next_tag));
      u_jobs.load_clip(name, 0, 1'b1, c);
      clips.push_back(c);
      budget_per_job = longint'(limit) + WATCHDOG_HANDLED;
      u_jobs.run_clips(clips, 1'b0, budget_per_job * (u_jobs.au_first[c].size() + 1));
      read_reg(REG_ERR_DROPPED, dropped);
      $display("campaign stream %s ends at cycle %0d: ERR_DROPPED %0d, %0d testbench errors", name, cycle, dropped,
               total_errors() - errors_before);
    end
    $fclose(fd);
  endtask

  // CTU_LIMIT of 1,000 cycles: the first CTU of each 64x64 IDR picture expires, the slice is aborted and the picture
  // is concealed in mid-grey, as there is no reference
  task automatic test_ctu_watchdog(); /*verilator no_inline_task*/
    localparam int unsigned LIMIT = 1000;
    int unsigned c;
    u_jobs.setup_streams();
    write_reg(REG_CTU_LIMIT, LIMIT);
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("intra8_64x64", 0, 1'b0, c);
    for (int unsigned unit = 0; unit < u_jobs.au_first[c].size(); unit++) begin
      logic [31:0] word;
      longint unsigned expired_at = 0;
      longint unsigned start = cycle;
      int unsigned got = 0;
      int unsigned index = u_jobs.jobs.size();
      int unsigned records = 0;
      comp_rec_t rec;
      u_jobs.submit_next(c);
      u_jobs.jobs[index].expect_clean = 1'b0;
      while (expired_at == 0 && cycle - start < 1000000) begin
        read_reg(REG_IRQ_STATUS, word);
        if (word[IRQ_WATCHDOG]) expired_at = cycle;
      end
      if (expired_at == 0) begin
        fail($sformatf("unit %0d: IRQ_STATUS.WATCHDOG never set with CTU_LIMIT %0d", unit, LIMIT));
        return;
      end
      write_reg(REG_IRQ_STATUS, 32'h1 << IRQ_WATCHDOG);
      while (got == 0 && cycle - expired_at < 200000) u_jobs.service(1'b0, got);
      if (got == 0) begin
        fail($sformatf("unit %0d: no completion within 200,000 cycles of the expiry", unit));
        return;
      end
      rec = u_jobs.completions[u_jobs.completions.size() - 1];
      $display("unit %0d: expiry seen at cycle %0d, completion read at %0d, handled in %0d cycles (target at most %0d)",
               unit, expired_at, u_jobs.jobs[index].done_cycle, u_jobs.jobs[index].done_cycle - expired_at,
               WATCHDOG_HANDLED);
      if (u_jobs.jobs[index].done_cycle - expired_at > WATCHDOG_HANDLED)
        fail($sformatf("unit %0d: expiry handled in %0d cycles", unit, u_jobs.jobs[index].done_cycle - expired_at));
      if (rec.status != DONE_DECODED || !rec.damaged || rec.concealed != 1)
        fail($sformatf("unit %0d: status %0d damaged %0d concealed %0d, expected decoded, damaged, 1 concealed CTU",
                       unit, rec.status, rec.damaged, rec.concealed));
      foreach (u_jobs.error_log[i]) begin
        err_rec_t err = u_jobs.error_log[i];
        if (err.tag != rec.tag) continue;
        records++;
        if (err.err_class != ERR_WATCHDOG || err.source != 11 || err.stream != 0 || err.poc != rec.poc ||
            err.slice_addr != 0 || err.ctu_addr != 0)
          fail($sformatf("unit %0d: record %s source %0d stream %0d POC %0d slice %0d CTU %0d, expected WATCHDOG from the CTU watchdog (11) on stream 0, POC %0d, slice 0, CTU 0",
                         unit, class_name(err.err_class), err.source, err.stream, err.poc, err.slice_addr,
                         err.ctu_addr, rec.poc));
      end
      if (records != 1 || rec.errors != 1)
        fail($sformatf("unit %0d: %0d records and %0d counted errors, expected one WATCHDOG record", unit, records,
                       rec.errors));
      for (int unsigned y = 0; y < 64; y++)
        for (int unsigned x = 0; x < 64; x++)
          if (u_mem.peek(u_jobs.jobs[index].luma + longint'(y) * u_jobs.jobs[index].pitch + x) != 8'd128 ||
              (y < 32 && u_mem.peek(u_jobs.jobs[index].chroma + longint'(y) * u_jobs.jobs[index].pitch + x) != 8'd128))
            begin
            fail($sformatf("unit %0d: sample at x %0d y %0d is not mid-grey", unit, x, y));
            return;
          end
    end
  endtask

  // reads of the bitstream buffer past its first 256 bytes (inside the first slice) answer SLVERR: a BUS record, the data used as zeros,
  // and the job completes
  task automatic test_bus_data(); /*verilator no_inline_task*/
    int unsigned c;
    int unsigned index;
    int unsigned got = 0;
    bit found = 1'b0;
    longint unsigned start;
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("intra8_64x64", 0, 1'b0, c);
    u_mem.add_fault(u_jobs.next_bits + 256, u_jobs.next_bits + 64'h1_0000, 2'(RESP_SLVERR), 1'b1, 1'b0, 1'b0);
    index = u_jobs.jobs.size();
    u_jobs.submit_next(c);
    u_jobs.jobs[index].expect_clean = 1'b0;
    start = cycle;
    while (got == 0 && cycle - start < 1000000) u_jobs.service(1'b0, got);
    if (got == 0) begin
      fail("no completion for the job whose bitstream reads fail");
      return;
    end
    foreach (u_jobs.error_log[i]) begin
      err_rec_t err = u_jobs.error_log[i];
      if (err.err_class == ERR_BUS && !found) begin
        found = 1'b1;
        if (err.tag != u_jobs.jobs[index].tag || err.stream != 0)
          fail($sformatf("BUS record tag %h stream %0d, expected tag %h stream 0", err.tag, err.stream,
                         u_jobs.jobs[index].tag));
      end
    end
    if (!found) fail("no BUS record for SLVERR on bitstream data");
    if (u_jobs.completions[0].status != DONE_DECODED || !u_jobs.completions[0].damaged)
      fail($sformatf("status %0d damaged %0d, expected a decoded, damaged picture", u_jobs.completions[0].status,
                     u_jobs.completions[0].damaged));
    u_jobs.check_error_counts();
  endtask

  // collocated motion reads of the first P picture answer SLVERR: nv_axi alone records each failing burst, nv_mvd
  // none, the picture completes damaged with every record counted, and the next picture, which predicts from it,
  // is damaged through the DPB
  task automatic test_mf_read_error(); /*verilator no_inline_task*/
    int unsigned c;
    int unsigned got;
    int unsigned done = 0;
    int unsigned first;
    int unsigned axi_records = 0;
    longint unsigned start;
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("p8_crop_100x60", 0, 1'b0, c);
    first = u_jobs.jobs.size();
    for (int k = 0; k < 3; k++) u_jobs.submit_next(c);
    u_mem.add_fault(u_jobs.jobs[first].mf, u_jobs.jobs[first].mf + u_jobs.mf_bytes(u_jobs.jobs[first]),
                    2'(RESP_SLVERR), 1'b1, 1'b0, 1'b0);
    u_jobs.jobs[first + 1].expect_clean = 1'b0;
    u_jobs.jobs[first + 2].expect_clean = 1'b0;
    start = cycle;
    while (done < 3 && cycle - start < 3000000) begin
      u_jobs.service(1'b0, got);
      done += got;
    end
    if (done < 3) begin
      fail($sformatf("%0d of 3 completions", done));
      return;
    end
    foreach (u_jobs.error_log[i]) begin
      err_rec_t err = u_jobs.error_log[i];
      if (err.source == 5) fail("a record from nv_mvd for a failing collocated read");
      if (err.err_class != ERR_BUS || err.source != 0 || err.tag != u_jobs.jobs[first + 1].tag)
        fail($sformatf("record class %0d source %0d tag %h, expected only BUS from nv_axi for tag %h", err.err_class,
                       err.source, err.tag, u_jobs.jobs[first + 1].tag));
      else axi_records++;
    end
    if (axi_records == 0) fail("no BUS record for the failing collocated reads");
    if (u_jobs.completions[0].damaged) fail("the I picture completed damaged");
    if (!u_jobs.completions[1].damaged || u_jobs.completions[1].errors != axi_records)
      fail($sformatf("P picture: damaged %0d, %0d errors, expected damaged with %0d", u_jobs.completions[1].damaged,
                     u_jobs.completions[1].errors, axi_records));
    if (!u_jobs.completions[2].damaged) fail("the picture that predicts from the damaged one is not damaged");
    u_jobs.check_error_counts();
  endtask

  // two descriptors that point at each other and never set LAST: after 64 a BUS record with detail 3 ends the
  // bitstream, and the job completes with no picture
  task automatic test_desc_loop(); /*verilator no_inline_task*/
    host_job_t job;
    int unsigned index;
    localparam longint unsigned LOOP = DESC_REGION + 64'h0900_0000;
    byte unsigned zeros [] = new[32];
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    foreach (zeros[i]) zeros[i] = 8'h00;
    for (int k = 0; k < 2; k++) begin
      longint unsigned desc = LOOP + longint'(32 * k);
      longint unsigned buffer = LOOP + 64'h1000 + longint'(64 * k);
      u_mem.load_bytes(buffer, zeros, 0, 32);
      u_mem.poke64(desc, 64'(buffer));
      u_mem.poke32(desc + 8, 32);
      u_mem.poke32(desc + 12, 32'd0);
      u_mem.poke64(desc + 16, 64'(LOOP + longint'(32 * (1 - k))));
      u_mem.poke64(desc + 24, 64'd0);
    end
    job.clip = 32'hffff;
    job.unit = 0;
    job.tag = u_jobs.next_tag;
    u_jobs.next_tag++;
    job.stream = 3;
    job.flags = 32'h1;
    job.desc = LOOP;
    job.luma = PIC_REGION + 64'h0e00_0000;
    job.chroma = job.luma + 64'h1_0000;
    job.mf = job.luma + 64'h2_0000;
    job.ref_copy = job.luma + 64'h3_0000;
    job.ref_luma_size = 8 * 64 * 8;
    job.ref_chroma_size = 8 * 64 * 4;
    job.pitch = 64;
    job.max_width = 64;
    job.max_height = 64;
    job.expect_status = DONE_NO_PICTURE;
    job.expect_clean = 1'b0;
    job.done_cycle = 0;
    u_jobs.submit_raw(job, index);
    drain(2000000, 1'b0);
    begin
      int unsigned bus = 0;
      foreach (u_jobs.error_log[i]) begin
        err_rec_t err = u_jobs.error_log[i];
        if (err.tag != job.tag) continue;
        if (err.err_class == ERR_BUS) begin
          bus++;
          if (err.detail != 3 || err.stream != 3)
            fail($sformatf("BUS record detail %0d stream %0d, expected detail 3 on stream 3", err.detail, err.stream));
        end
      end
      if (bus != 1) fail($sformatf("%0d BUS records for a loop of descriptors, expected one", bus));
    end
    u_jobs.check_error_counts();
  endtask

  // the first access unit's SPS is edited to 64x96 (intra8_64x64_xor51-80), which the 64x64 buffers do not hold:
  // an UNSUPPORTED record and no picture for it, no write outside the buffers, and the next units decode clean
  task automatic test_sps_enlarged(); /*verilator no_inline_task*/
    int unsigned c;
    bit found = 1'b0;
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("intra8_64x64_xor51-80", 0, 1'b0, c);
    if (u_jobs.au_first[c].size() == 0) return;
    for (int unsigned unit = 0; unit < u_jobs.au_first[c].size(); unit++) begin
      int unsigned index = u_jobs.jobs.size();
      u_jobs.submit_next(c);
      if (unit == 0) begin
        u_jobs.jobs[index].expect_status = DONE_NO_PICTURE;
        u_jobs.jobs[index].expect_clean = 1'b0;
      end
    end
    drain(4000000, 1'b0);
    foreach (u_jobs.error_log[i]) begin
      err_rec_t err = u_jobs.error_log[i];
      if (err.tag == u_jobs.jobs[0].tag && err.err_class == ERR_UNSUPPORTED && err.stream == 0) found = 1'b1;
    end
    if (!found) fail("no UNSUPPORTED record for an SPS larger than the job's buffers");
    u_jobs.check_error_counts();
  endtask

  // cycles per 4,096 luma samples, a 64x64 CTU, over pictures that are whole CTUs; every picture counts, and the
  // IRAP and inter pictures are split by the cycles from the previous completion to their own
  task automatic report_ctu_figure(); /*verilator no_inline_task*/
    real per_ctu;
    real startup;
    real ctus;
    real inter_ctus;
    longint unsigned span = u_jobs.last_done - u_jobs.first_commit;
    if (u_jobs.total_samples == 0) begin
      fail("cycles per CTU: no picture decoded, the figure cannot be measured");
      return;
    end
    if (u_jobs.partial_pictures != 0)
      fail($sformatf("cycles per CTU: %0d pictures are not whole 64x64 CTUs", u_jobs.partial_pictures));
    ctus = real'(u_jobs.total_samples) / 4096.0;
    inter_ctus = real'(u_jobs.total_samples - u_jobs.irap_samples) / 4096.0;
    per_ctu = real'(span) / ctus;
    startup = u_jobs.startup_count > 0 ? real'(u_jobs.startup_sum) / real'(u_jobs.startup_count) : -1.0;
    $display("FIGURE cycles_per_64x64_ctu %0.1f target at most %0.1f: %s (%0d cycles, %0.1f CTUs, %0d pictures, IRAP pictures included)",
             per_ctu, CTU_CYCLES_TARGET, per_ctu <= CTU_CYCLES_TARGET ? "MET" : "MISSED", span, ctus,
             u_jobs.total_pictures);
    $display("FIGURE cycles_per_64x64_ctu_inter_pictures %0.1f, no target (%0d cycles, %0.1f CTUs, %0d pictures)",
             inter_ctus > 0.0 ? real'(span - u_jobs.irap_cycles) / inter_ctus : 0.0, span - u_jobs.irap_cycles,
             inter_ctus, u_jobs.total_pictures - u_jobs.irap_pictures);
    $display("FIGURE cycles_per_64x64_ctu_irap_pictures %0.1f, no target (%0d cycles, %0.1f CTUs, %0d pictures)",
             u_jobs.irap_samples > 0 ? real'(u_jobs.irap_cycles) * 4096.0 / real'(u_jobs.irap_samples) : 0.0,
             u_jobs.irap_cycles, real'(u_jobs.irap_samples) / 4096.0, u_jobs.irap_pictures);
    for (int unsigned c = 0; c < u_jobs.num_clips; c++)
      if (u_jobs.clip_samples[c] > 0)
        $display("FIGURE cycles_per_64x64_ctu_clip %s %0.1f, no target (%0d pictures)", u_jobs.clip_name[c],
                 real'(u_jobs.clip_cycles[c]) * 4096.0 / real'(u_jobs.clip_samples[c]), u_jobs.clip_pictures[c]);
    $display("FIGURE per_picture_overhead %0.1f cycles (gap from one picture's last sample write to the next one's first, mean of %0d); cycles per picture %0.1f",
             startup, u_jobs.startup_count, real'(span) / real'(u_jobs.total_pictures));
    perf_ctus = ctus;
    if (per_ctu > CTU_CYCLES_TARGET) fail("cycles per 64x64 CTU above the target");
  endtask

  task automatic report_bins_figure(); /*verilator no_inline_task*/
    longint unsigned bin_count;
    longint unsigned busy_count;
    real ratio;
    u_jobs.reg_read64(REG_PERF_BINS, bin_count);
    u_jobs.reg_read64(REG_PERF_CABAC_BUSY, busy_count);
    if (busy_count == 0 || bin_count == 0) begin
      fail($sformatf("bins per busy cycle: PERF_BINS %0d, PERF_CABAC_BUSY %0d, the figure cannot be measured", bin_count, busy_count));
      return;
    end
    ratio = real'(bin_count) / real'(busy_count);
    $display("FIGURE bins_per_busy_cycle %0.3f target at least %0.1f: %s (%0d bins in %0d busy cycles)", ratio,
             BINS_PER_CYCLE_TARGET, ratio >= BINS_PER_CYCLE_TARGET ? "MET" : "MISSED", bin_count, busy_count);
    if (ratio < BINS_PER_CYCLE_TARGET) fail("bins per busy cycle below the target");
  endtask

  `include "tb_nv_vdec_recovery.svh"

  initial begin
    int unsigned clips [$];
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("test %s, build %0d streams %0dx%0d %0d bits", test_name, NUM_STREAMS, MAX_PIC_WIDTH, MAX_PIC_HEIGHT,
             MAX_BIT_DEPTH);
    reset_dut(10);
    case (test_name)
      "count_write_errors": test_count_write_errors();
      "count_limit_sweep":  test_count_limit_sweep();
      "limit_kill":         test_limit_kill();
      "queued_kill":        test_queued_kill();
      "bus_damage":         test_bus_damage();
      "reset_async":        test_reset_async();
      "regs":            test_regs();
      "unmapped":        test_unmapped();
      "same_cycle":      test_same_cycle();
      "queue_full":      test_queue_full();
      "irq":             test_irq();
      "err_fifo_full":   test_err_fifo_full();
      "err_fifo_damage": test_err_fifo_damage();
      "params_only":     test_params_only();
      "unsupported":     test_unsupported_depth();
      "job_limit":       test_job_limit();
      "reset_traffic":   test_reset_traffic(1'b0);
      "random_init":     test_reset_traffic(1'b1);
      "decode":          test_decode(clips);
      "damage":          test_decode(clips);
      "campaign":        test_campaign();
      "ctu_watchdog":    test_ctu_watchdog();
      "bus_data":        test_bus_data();
      "mf_read_error":   test_mf_read_error();
      "desc_loop":       test_desc_loop();
      "sps_enlarged":    test_sps_enlarged();
      "perf_ctu": begin
        test_decode(clips);
        report_ctu_figure();
      end
      "perf_bins": begin
        test_decode(clips);
        report_bins_figure();
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(50);
    u_mem.report();
    $display("test %s: %0d register accesses, %0d read beats, %0d write beats, %0d cycles", test_name,
             u_host.accesses, u_mem.read_beats, u_mem.write_beats, cycle);
    if (total_errors() == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total_errors());
    $finish;
  end

endmodule
