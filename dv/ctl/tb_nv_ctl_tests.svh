// register access
task automatic t_regs();
  logic [31:0] data, value, prior;
  logic [ 1:0] resp;
  logic [15:0] unmapped[$];

  // reset values and write-only reads
  foreach (regs[i]) begin
    rd(regs[i].addr, data);
    check(data == (regs[i].access == ACC_WO ? 32'd0 : regs[i].reset), $sformatf(
          "%s: reset value %08h", regs[i].name, data));
  end

  // unmapped words answer SLVERR, read 0 and take no write
  unmapped = '{
      16'h000C,
      16'h002C,
      16'h0030,
      16'h00FC,
      16'h0144,
      16'h0148,
      16'h01FC,
      16'h0280,
      16'h02FC,
      16'h0324,
      16'h03FC,
      16'h0418,
      16'h041C,
      16'h0424,
      16'h04FC,
      16'h0520,
      16'h0600,
      16'h1000,
      16'h8000,
      16'hFFFC
  };
  foreach (unmapped[i]) begin
    check(!is_mapped(unmapped[i]), "test list holds a mapped word");
    host_read(unmapped[i], data, resp);
    check(resp == 2'b10 && data == 0, $sformatf(
          "unmapped read %04h: resp %0d data %08h", unmapped[i], resp, data));
    host_write(unmapped[i], 32'hFFFF_FFFF, resp);
    check(resp == 2'b10, $sformatf("unmapped write %04h: resp %0d", unmapped[i], resp));
  end
  foreach (regs[i]) begin
    if (regs[i].access != ACC_WO && regs[i].addr != R_STATUS) begin
      rd(regs[i].addr, data);
      check(data == regs[i].reset, $sformatf("%s changed by unmapped writes", regs[i].name));
    end
  end

  // read-write registers hold what was written, read-only ones ignore writes
  foreach (regs[i]) begin
    if (regs[i].access == ACC_RW && regs[i].addr < R_PERF) begin
      value = $urandom();
      wr(regs[i].addr, value);
      expect_reg(regs[i].addr, '1, value & regs[i].mask, regs[i].name);
      if (regs[i].addr == R_CTRL) wr(R_CTRL, 0);
    end else if (regs[i].access == ACC_RO) begin
      rd(regs[i].addr, prior);
      wr(regs[i].addr, $urandom());
      expect_reg(regs[i].addr, '1, prior, {regs[i].name, " after a write"});
    end
  end

  // performance counters: a read of the low half latches the high half
  for (int k = 0; k < 4; k++) begin
    logic [31:0] lo, hi;
    lo = $urandom();
    hi = $urandom();
    wr(R_PERF + 16'(8 * k), lo);
    wr(R_PERF + 16'(8 * k + 4), hi);
    expect_reg(R_PERF + 16'(8 * k), '1, lo, $sformatf("PERF%0d_LO", k));
    expect_reg(R_PERF + 16'(8 * k + 4), '1, hi, $sformatf("PERF%0d_HI", k));
    wr(R_PERF + 16'(8 * k + 4), 0);
    expect_reg(R_PERF + 16'(8 * k + 4), '1, hi, $sformatf("PERF%0d_HI latched", k));
    expect_reg(R_PERF + 16'(8 * k), '1, lo, $sformatf("PERF%0d_LO again", k));
    expect_reg(R_PERF + 16'(8 * k + 4), '1, 0, $sformatf("PERF%0d_HI relatched", k));
  end

  // a partial strobe writes the whole word
  host_write(R_CTU_LIMIT, 32'h1234_5678, resp, 4'b0001);
  check(resp == 0, "strobed write response");
  expect_reg(R_CTU_LIMIT, '1, 32'h1234_5678, "CTU_LIMIT after a partial strobe");

  // a read meeting a write of the same register returns the old value
  host_delay = 0;
  fork
    wr(R_JOB_LIMIT, 32'hCAFE_0001);
    rd(R_JOB_LIMIT, data);
  join
  rd(R_JOB_LIMIT, value);
  check(value == 32'hCAFE_0001, "JOB_LIMIT after the meeting write");
  check(data != 32'hCAFE_0001, $sformatf("read meeting a write returned the new value %08h", data));
  host_delay = 2;

  // empty FIFO heads and pops
  wr(R_COMP_POP, 1);
  wr(R_ERR_POP, 1);
  expect_reg(R_STATUS, '1, 0, "STATUS after pops of empty FIFOs");
  expect_reg(R_COMP_W0, '1, 0, "COMP_W0 when empty");
  expect_reg(R_ERR_W0, '1, 0, "ERR_W0 when empty");
endtask

// access in the first cycle after reset
task automatic t_first_access();
  logic [31:0] data;
  logic got_r;
  logic got_b;
  for (int round = 0; round < 2; round++) begin
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    // present the access in the cycle reset ends
    rst_n   = 1'b1;
    awvalid = 1'b1;
    awaddr  = R_CTU_LIMIT;
    wvalid  = 1'b1;
    wdata   = 32'h0000_1111 * (round + 1);
    arvalid = 1'b1;
    araddr  = round == 0 ? R_ID : R_CTU_LIMIT;
    #1;
    check(awready && wready && arready, "registers not ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    // the two responses may come in either order
    got_r   = 1'b0;
    got_b   = 1'b0;
    while (!got_r || !got_b) begin
      if (rvalid && !got_r) begin
        got_r = 1'b1;
        data  = rdata;
        check(rresp == 0, "first read response");
        check(data == (round == 0 ? 32'h4E56_0100 : 32'h0003_0D40), $sformatf(
              "first read returned %08h", data));
      end
      if (bvalid && !got_b) begin
        got_b = 1'b1;
        check(bresp == 0, "first write response");
      end
      @(negedge clk);
    end
    bready = 1'b0;
    rready = 1'b0;
    expect_reg(R_CTU_LIMIT, '1, 32'h0000_1111 * (round + 1),
               "CTU_LIMIT written in the first cycle");
  end
endtask

// job queue: refusal when full, dispatch order and records
task automatic set_contexts();
  for (int s = 0; s < NUM_STREAMS; s++) begin
    ctx_model[s] = {8'($urandom()), $urandom()};
    wr(R_CTX_BASE + 16'(8 * s), ctx_model[s][31:0]);
    wr(R_CTX_BASE + 16'(8 * s + 4), 32'(ctx_model[s][39:32]));
  end
endtask

task automatic finish_job(input int index, input done_status_e status);
  if (!jobs[index].info_seen) pulse_pic_info(index, status);
  if (status == DONE_DECODED) begin
    pulse_progress(index, 0, 1'b0, 1'b1);
    pulse_pic_done(index);
  end
endtask

task automatic wait_for(input int unsigned count, ref int unsigned counter, input string what);
  int guard;
  guard = 0;
  while (counter < count && guard < 50000) begin
    @(negedge clk);
    guard++;
  end
  check(counter >= count, $sformatf("%s: %0d of %0d", what, counter, count));
endtask

task automatic t_queue();
  logic refused;
  logic [31:0] status;
  set_contexts();
  fe_accept  = 40;
  hdr_accept = 60;
  for (int i = 0; i < 16; i++) begin
    commit_job($urandom_range(0, NUM_STREAMS - 1), 16'(i), refused);
    check(!refused, $sformatf("commit %0d refused", i));
  end
  expect_reg(R_STATUS, 32'h0300_001F, 32'h0100_0010, "STATUS with 16 jobs queued");
  check(!fe_job_valid, "a job was dispatched while ENABLE is clear");
  commit_job(3, 16'hBEEF, refused);
  check(refused, "commit into a full queue was accepted");
  expect_reg(R_STATUS, 32'h0300_001F, 32'h0300_0010, "STATUS after a refused commit");
  expect_reg(R_IRQ_STATUS, '1, 32'h8, "IRQ_STATUS after a refused commit");
  wr(R_IRQ_STATUS, 32'h8);
  expect_reg(R_IRQ_STATUS, '1, 0, "IRQ_STATUS after W1C");

  wr(R_CTRL, 1);
  wait_for(16, fe_pops, "front-end records");
  wait_for(16, hdr_pops, "header records");
  check(bounds_seen == 16, "bounds of every job");
  expect_reg(R_STATUS, 32'h0400_001F, 32'h0400_0010, "STATUS with 16 jobs running");

  for (int i = 0; i < 16; i++) finish_job(i, DONE_DECODED);
  wait_for(16, job_done_seen, "job_done pulses");
  expect_reg(R_STATUS, 32'h0500_1F1F, 32'h0000_1000, "STATUS with 16 completions held");
  for (int i = 0; i < 16; i++) check_completion(i);
  expect_reg(R_STATUS, '1, 32'h0200_0000, "STATUS when idle after a refused commit");
  commit_job(5, 16'h0042, refused);
  check(!refused, "commit after the queue drained was refused");
  expect_reg(R_STATUS, 32'h0200_0000, 32'h0000_0000, "last commit refused cleared");
endtask

// completion order with out-of-order picture ends
task automatic t_completion();
  logic refused;
  int order[$];
  err_event_t e;
  set_contexts();
  wr(R_CTRL, 1);
  for (int round = 0; round < 3; round++) begin
    int first;
    first = jobs.size();
    for (int i = 0; i < 6; i++) begin
      commit_job($urandom_range(0, NUM_STREAMS - 1), 16'($urandom()), refused);
      check(!refused, "commit refused");
    end
    for (int i = first; i < first + 6; i++) begin
      wait_started(i);
      pulse_pic_info(
          i, i == first + 2 ? DONE_NO_PICTURE : (i == first + 4 ? DONE_SKIPPED : DONE_DECODED));
      if ($urandom_range(0, 1))
        raise_error($urandom_range(0, NUM_ERR_SRC - 1), i, ERR_SYNTAX_RANGE, e);
      if (jobs[i].info.status == DONE_DECODED) begin
        pulse_progress(i, 0, 1'b0, 1'b0);
        pulse_progress(i, 1, $urandom_range(0, 1), 1'b0);
        pulse_progress(i, 2, 1'b0, 1'b1);
      end
    end
    order.delete();
    for (int i = first; i < first + 6; i++) begin
      if (jobs[i].info.status == DONE_DECODED) order.push_back(i);
    end
    order.shuffle();
    foreach (order[k]) begin
      pulse_pic_done(order[k]);
      wait_cycles($urandom_range(0, 20));
    end
    wait_for(first + 6, job_done_seen, "completions");
    expect_reg(R_IRQ_STATUS, 32'h1, 32'h1, "COMPLETION interrupt");
    for (int i = first; i < first + 6; i++) begin
      err_rec_t r;
      logic valid;
      check_completion(i);
    end
    // drain the error records of this round
    while (1) begin
      err_rec_t r;
      logic valid;
      pop_error(r, valid);
      if (!valid) break;
    end
  end
  expect_reg(R_STATUS, '1, 0, "STATUS when idle");
endtask

// error FIFO: order, contents, drop count when full
task automatic t_errors();
  logic refused;
  err_event_t e;
  err_rec_t got;
  logic valid;
  logic [31:0] status;
  set_contexts();
  wr(R_CTRL, 1);
  commit_job(7, 16'h1234, refused);
  commit_job(2, 16'h5678, refused);
  wait_started(0);
  wait_started(1);
  pulse_pic_info(0, DONE_DECODED);
  for (int n = 0; n < 70; n++) begin
    int source, index;
    source = $urandom_range(0, NUM_ERR_SRC - 1);
    index  = $urandom_range(0, 1);
    raise_error(source, index, err_class_e'($urandom_range(0, 11)), e);
    if (n < 64) err_expect.push_back(expected_error(source, index, e));
    wait_cycles($urandom_range(0, 3));
  end
  wait_cycles(10);
  expect_reg(R_STATUS, 32'h007F_0000, 32'h0040_0000, "STATUS with a full error FIFO");
  expect_reg(R_ERR_DROPPED, '1, 6, "ERR_DROPPED");
  expect_reg(R_IRQ_STATUS, 32'h6, 32'h6, "ERROR and ERROR_DROPPED interrupts");
  foreach (err_expect[i]) begin
    pop_error(got, valid);
    for (int w = 0; w < 6; w++) begin
      check(got.w[w] == err_expect[i].w[w], $sformatf(
            "error record %0d W%0d %08h, expected %08h", i, w, got.w[w], err_expect[i].w[w]));
    end
  end
  err_expect.delete();
  expect_reg(R_ERR_W0, '1, 0, "ERR_W0 when empty");

  // every source in one cycle
  @(negedge clk);
  for (int s = 0; s < NUM_ERR_SRC; s++) begin
    err_event_t ev;
    ev            = '0;
    ev.err_class  = ERR_TRUNCATED;
    ev.detail     = 8'(s);
    ev.job        = job_t'(jobs[1].slot);
    ev.nal_offset = 32'(s * 100);
    err_valid[s]  = 1'b1;
    err[s]        = ev;
    jobs[1].errors++;
    err_expect.push_back(expected_error(s, 1, ev));
  end
  // then nv_axi in the next cycle, behind the whole burst, and nv_sao with nv_bsdma in the cycle after
  begin
    err_event_t late[3];
    int late_source[3];
    late_source = '{ERR_SRC_AXI, ERR_SRC_SAO, ERR_SRC_BSDMA};
    for (int k = 0; k < 3; k++) begin
      late[k]           = '0;
      late[k].err_class = ERR_BUS;
      late[k].detail    = 8'(100 + k);
      late[k].job       = job_t'(jobs[0].slot);
      jobs[0].errors++;
      jobs[0].bus = 1'b1;
    end
    @(negedge clk);
    err_valid              = '0;
    err_valid[ERR_SRC_AXI] = 1'b1;
    err[ERR_SRC_AXI]       = late[0];
    @(negedge clk);
    err_valid = '0;
    for (int k = 1; k < 3; k++) begin
      err_valid[late_source[k]] = 1'b1;
      err[late_source[k]]       = late[k];
    end
    err_expect.push_back(expected_error(late_source[0], 0, late[0]));
    err_expect.push_back(expected_error(late_source[2], 0, late[2]));
    err_expect.push_back(expected_error(late_source[1], 0, late[1]));
  end
  @(negedge clk);
  err_valid = '0;
  wait_cycles(30);
  expect_reg(R_STATUS, 32'h007F_0000, 32'(NUM_ERR_SRC + 3) << 16,
             "STATUS after a burst from every source");
  // records follow the order of the events, and those of one cycle are in unit order
  for (int n = 0; n < NUM_ERR_SRC + 3; n++) begin
    pop_error(got, valid);
    check(got.w == err_expect[n].w, $sformatf(
          "burst record %0d: W0 %08h, expected %08h", n, got.w[0], err_expect[n].w[0]));
  end
  err_expect.delete();

  // the drop counter saturates, and a write sets it
  wr(R_ERR_DROPPED, 32'hFFFF_FFFE);
  for (int n = 0; n < 67; n++) begin
    raise_error(ERR_SRC_HDR, 0, ERR_PARAM_SET, e);
  end
  wait_cycles(10);
  expect_reg(R_ERR_DROPPED, '1, 32'hFFFF_FFFF, "ERR_DROPPED saturates");
  for (int n = 0; n < 64; n++) pop_error(got, valid);

  // events nv_axi could not queue count as dropped records and raise ERROR_DROPPED
  wr(R_ERR_DROPPED, 32'd0);
  wr(R_IRQ_STATUS, 32'h4);
  expect_reg(R_IRQ_STATUS, 32'h4, 32'h0, "ERROR_DROPPED cleared");
  @(negedge clk);
  axi_err_lost     = 3'b111;
  axi_err_lost_job = {job_t'(jobs[1].slot), job_t'(jobs[0].slot), job_t'(jobs[1].slot)};
  jobs[0].errors++;
  jobs[1].errors += 2;
  jobs[0].bus = 1'b1;
  jobs[1].bus = 1'b1;
  @(negedge clk);
  axi_err_lost     = 3'b010;
  axi_err_lost_job = {job_t'(jobs[1].slot), job_t'(jobs[0].slot), job_t'(jobs[1].slot)};
  jobs[0].errors++;
  @(negedge clk);
  axi_err_lost = '0;
  wait_cycles(5);
  expect_reg(R_ERR_DROPPED, '1, 32'd4, "ERR_DROPPED after four events lost in nv_axi");
  expect_reg(R_IRQ_STATUS, 32'h4, 32'h4, "ERROR_DROPPED after events lost in nv_axi");

  // error counts reach the completion records
  finish_job(0, DONE_DECODED);
  finish_job(1, DONE_DECODED);
  wait_for(2, job_done_seen, "completions");
  check_completion(0);
  check_completion(1);
endtask

// interrupt
task automatic t_irq();
  logic refused;
  err_event_t e;
  set_contexts();
  wr(R_CTRL, 1);
  commit_job(1, 16'h0001, refused);
  wait_started(0);
  wr(R_IRQ_ENABLE, 32'h2);
  raise_error(ERR_SRC_CTU, 0, ERR_END_OF_SLICE, e);
  wait_cycles(8);
  check(irq, "o_irq low with ERROR pending and enabled");
  wr(R_IRQ_STATUS, 32'h3D);
  wait_cycles(4);
  check(irq, "W1C of other bits cleared ERROR");
  wr(R_IRQ_STATUS, 32'h2);
  wait_cycles(4);
  check(!irq, "o_irq high after W1C");
  expect_reg(R_IRQ_STATUS, 32'h2, 0, "ERROR bit after W1C");
  raise_error(ERR_SRC_CTU, 0, ERR_END_OF_SLICE, e);
  wr(R_IRQ_ENABLE, 0);
  wait_cycles(4);
  check(!irq, "o_irq high while disabled");
  expect_reg(R_IRQ_STATUS, 32'h2, 32'h2, "ERROR bit while disabled");
  // a stalled back-end stage is fatal
  wr(R_IRQ_ENABLE, 32'h20);
  raise_error(ERR_SRC_INTER, 0, ERR_WATCHDOG, e);
  wait_cycles(8);
  check(irq, "FATAL did not raise o_irq");
  expect_reg(R_IRQ_STATUS, 32'h20, 32'h20, "FATAL bit");
  raise_error(ERR_SRC_HDR, 0, ERR_WATCHDOG, e);
  wr(R_IRQ_STATUS, 32'h20);
  wait_cycles(8);
  expect_reg(R_IRQ_STATUS, 32'h20, 0, "a front-end watchdog event is not FATAL");
  finish_job(0, DONE_DECODED);
  wait_for(1, job_done_seen, "completion");
  expect_reg(R_IRQ_STATUS, 32'h1, 32'h1, "COMPLETION bit");
endtask

// the CTU watchdog stays quiet while the front end is held behind a full completion FIFO
task automatic t_watchdog_held();
  logic refused;
  int a, b, c, d;
  logic [31:0] data;
  set_contexts();
  wr(R_CTU_LIMIT, 300);
  wr(R_JOB_LIMIT, 2000);
  wr(R_CTRL, 1);
  for (int i = 0; i < 16; i++) begin
    commit_job(i % NUM_STREAMS, 16'(i), refused);
    wait_started(i);
    finish_job(i, DONE_DECODED);
  end
  wait_for(16, job_done_seen, "completions");
  expect_reg(R_STATUS, 32'h1F00, 32'h1000, "completion FIFO full");

  a = jobs.size();
  commit_job(3, 16'hA, refused);
  commit_job(4, 16'hB, refused);
  commit_job(5, 16'hC, refused);
  b = a + 1;
  c = a + 2;
  wait_started(a);
  pulse_pic_info(a, DONE_DECODED);
  pulse_progress(a, 0, 1'b0, 1'b1);
  pulse_pic_done(a);
  wait_started(b);
  pulse_pic_info(b, DONE_DECODED);
  pulse_progress(b, 0, 1'b0, 1'b1);
  pulse_pic_done(b);
  wait_started(c);
  pulse_pic_info(c, DONE_DECODED);
  pulse_progress(c, 0, 1'b0, 1'b0);
  @(negedge clk);
  fe_held = 1'b1;
  wait_cycles(3000);
  check(abort_log.size() == 0, "ctu_abort while the front end was held");
  check(kill_log.size() == 0, "kill while waiting for completion room");
  expect_reg(R_IRQ_STATUS, 32'h10, 0, "WATCHDOG interrupt while held");
  expect_reg(R_STATUS, 32'h007F_0000, 0, "error record while held");
  check(job_done_seen == 16, "a job completed into a full FIFO");

  for (int i = 0; i < 16; i++) check_completion(i);
  wait_for(18, job_done_seen, "completions after room was made");
  @(negedge clk);
  fe_held = 1'b0;
  pulse_progress(c, 1, 1'b0, 1'b0);
  pulse_progress(c, 2, 1'b0, 1'b1);
  pulse_pic_done(c);
  wait_for(19, job_done_seen, "completion of the held job");
  check_completion(a);
  check_completion(b);
  check_completion(c);
  check(abort_log.size() == 0 && kill_log.size() == 0, "abort or kill for a clean job");
  expect_reg(R_STATUS, 32'h007F_0000, 0, "no error record for the held job");

  // without the hold the same stall expires
  d = jobs.size();
  commit_job(6, 16'hD, refused);
  wait_started(d);
  pulse_pic_info(d, DONE_DECODED);
  pulse_progress(d, 0, 1'b0, 1'b0);
  wait_cycles(340);
  check(abort_log.size() == 1 && int'(abort_log[0]) == jobs[d].slot, "CTU watchdog did not expire");
  expect_reg(R_IRQ_STATUS, 32'h10, 32'h10, "WATCHDOG interrupt");
  rd(R_ERR_W0, data);
  check(
      data[0] && data[4:1] == 4'(ERR_WATCHDOG) && data[23:16] == 8'd1 && data[31:24] == 8'(NUM_ERR_SRC),
      $sformatf("watchdog record W0 %08h", data));
  jobs[d].errors = 1;

  // the same CTU expires once, however long it takes to be concealed
  wait_cycles(1000);
  check(abort_log.size() == 1, $sformatf("%0d CTU watchdog expiries for one CTU", abort_log.size()
        ));
  expect_reg(R_STATUS, 32'h007F_0000, 32'h0001_0000, "one WATCHDOG record for one CTU");

  // the next CTU is watched again
  pulse_progress(d, 1, 1'b1, 1'b0);
  wait_cycles(340);
  check(abort_log.size() == 2 && int'(abort_log[1]) == jobs[d].slot,
        "CTU watchdog not armed by the next CTU");
  expect_reg(R_STATUS, 32'h007F_0000, 32'h0002_0000, "a WATCHDOG record for the next CTU");
  jobs[d].errors = 2;
  wr(R_CTU_LIMIT, 0);
  pulse_progress(d, 2, 1'b1, 1'b1);
  pulse_pic_done(d);
  wait_for(20, job_done_seen, "completion after the watchdog");
  check_completion(d);

  // a job's headers before its first slice are not timed; its first CTU is, from the slice's query
  begin
    int e;
    conceal_rsp_t rsp;
    e = jobs.size();
    wr(R_CTU_LIMIT, 300);
    commit_job(7, 16'hE, refused);
    wait_started(e);
    pulse_pic_info(e, DONE_DECODED);
    wait_cycles(900);
    check(abort_log.size() == 2, "CTU watchdog expired before the first slice");
    query(e, 0, 4, 1'b0, rsp);
    wait_cycles(340);
    check(abort_log.size() == 3 && int'(abort_log[2]) == jobs[e].slot,
          "CTU watchdog did not expire on the first CTU of a slice");
    jobs[e].errors = 1;
    wr(R_CTU_LIMIT, 0);
    for (int a = 0; a < 4; a++) pulse_progress(e, a, 1'b1, 1'b0);
    pulse_progress(e, 0, 1'b0, 1'b1);
    pulse_pic_done(e);
    wait_for(21, job_done_seen, "completion after the first-slice expiry");
    while (1) begin
      err_rec_t r;
      logic valid;
      pop_error(r, valid);
      if (!valid) break;
    end
    check_completion(e);
  end
endtask

// job limit in the front end and in the back end
task automatic t_job_limit();
  logic refused;
  logic [31:0] data;
  err_rec_t r;
  logic valid;
  set_contexts();
  wr(R_CTU_LIMIT, 0);
  wr(R_JOB_LIMIT, 1000);
  wr(R_CTRL, 1);
  // the front end takes one job at a time here
  fe_accept = 0;
  commit_job(1, 16'h0101, refused);
  commit_job(2, 16'h0202, refused);
  commit_job(3, 16'h0303, refused);
  fe_accept = 100;
  wait_started(0);
  fe_accept = 0;
  pulse_pic_info(0, DONE_DECODED);
  pulse_progress(0, 0, 1'b0, 1'b0);
  wait_cycles(1100);
  check(kill_log.size() == 1 && int'(kill_log[0]) == jobs[0].slot,
        "no kill for a job still in the front end");
  jobs[0].aborted = 1'b1;
  jobs[0].errors  = 1;
  pop_error(r, valid);
  check(valid && r.w[0][4:1] == 4'(ERR_WATCHDOG) && r.w[0][23:16] == 8'd2 && r.w[1] == 32'h0101,
        $sformatf("job-limit record W0 %08h W1 %08h", r.w[0], r.w[1]));
  // nv_ctu conceals the rest of the picture
  pulse_progress(0, 1, 1'b1, 1'b0);
  pulse_progress(0, 2, 1'b1, 1'b1);
  pulse_pic_done(0);

  // a job that has left the front end is only recorded
  fe_accept = 100;
  wait_started(1);
  fe_accept = 0;
  pulse_pic_info(1, DONE_DECODED);
  pulse_progress(1, 0, 1'b0, 1'b1);
  wait_cycles(1100);
  check(kill_log.size() == 1, "kill for a job in the back end");
  jobs[1].errors = 1;
  pop_error(r, valid);
  check(valid && r.w[0][4:1] == 4'(ERR_WATCHDOG) && r.w[1] == 32'h0202,
        "back-end job-limit record");
  pulse_pic_done(1);

  // the next job is unaffected
  wr(R_JOB_LIMIT, 0);
  fe_accept = 100;
  wait_started(2);
  finish_job(2, DONE_DECODED);
  wait_for(3, job_done_seen, "completions");
  check_completion(0);
  check_completion(1);
  check_completion(2);
  expect_reg(R_IRQ_STATUS, 32'h10, 32'h10, "WATCHDOG interrupt for the job limit");
endtask

// concealment control
task automatic t_conceal();
  logic refused;
  conceal_rsp_t rsp;
  err_rec_t r;
  logic valid;
  set_contexts();
  wr(R_CTRL, 1);
  commit_job(9, 16'h0909, refused);
  commit_job(10, 16'h0A0A, refused);
  wait_started(0);
  pulse_pic_info(0, DONE_DECODED);
  query(0, 0, 20, 1'b0, rsp);
  check(!rsp.skip_slice && rsp.count == 0, "first slice at 0");
  for (int a = 0; a < 5; a++) pulse_progress(0, a, 1'b0, 1'b0);
  query(0, 8, 20, 1'b0, rsp);
  check(!rsp.skip_slice && rsp.count == 3, $sformatf("gap prior CTU 8: count %0d", rsp.count));
  for (int a = 5; a < 8; a++) pulse_progress(0, a, 1'b1, 1'b0);
  for (int a = 8; a < 11; a++) pulse_progress(0, a, 1'b0, 1'b0);
  query(0, 9, 20, 1'b0, rsp);
  check(rsp.skip_slice, "segment behind the next expected CTU was not skipped");
  jobs[0].errors++;
  query(0, 0, 20, 1'b1, rsp);
  check(!rsp.skip_slice && rsp.count == 9, $sformatf("end of picture: count %0d", rsp.count));
  for (int a = 11; a < 20; a++) pulse_progress(0, a, 1'b1, 1'b0);
  pulse_progress(0, 0, 1'b0, 1'b1);
  pop_error(r, valid);
  check(
      valid && r.w[0][4:1] == 4'(ERR_SLICE_ORDER) && r.w[3] == {16'd11, 16'd9} && r.w[1] == 32'h0909,
      $sformatf("slice-order record W0 %08h W3 %08h", r.w[0], r.w[3]));
  pulse_pic_done(0);

  // a new picture starts at CTU 0
  wait_started(1);
  pulse_pic_info(1, DONE_DECODED);
  query(1, 2, 6, 1'b0, rsp);
  check(!rsp.skip_slice && rsp.count == 2, $sformatf("missing first slice: count %0d", rsp.count));
  for (int a = 0; a < 6; a++) pulse_progress(1, a, a < 2, 1'b0);
  pulse_progress(1, 0, 1'b0, 1'b1);
  pulse_pic_done(1);
  wait_for(2, job_done_seen, "completions");
  check_completion(0);
  check_completion(1);
endtask

// performance counters
task automatic t_perf();
  logic refused;
  logic [31:0] lo, hi, first, second;
  int bin_total;
  int busy_total;
  longint unsigned t0;
  for (int k = 0; k < 8; k++) wr(R_PERF + 16'(4 * k), 0);
  expect_reg(R_PERF, '1, 0, "PERF_CYCLES idle");
  commit_job(0, 16'h1, refused);
  rd(R_PERF, first);
  t0 = cycle;
  wait_cycles(500);
  rd(R_PERF, second);
  check(second - first >= 32'(cycle - t0 - 8) && second - first <= 32'(cycle - t0 + 8), $sformatf(
        "PERF_CYCLES advanced %0d in about %0d cycles", second - first, cycle - t0));
  wr(R_CTRL, 1);
  wait_started(0);
  for (int a = 0; a < 37; a++) pulse_progress(0, a, a % 3 == 0, 1'b0);
  bin_total  = 0;
  busy_total = 0;
  for (int n = 0; n < 300; n++) begin
    @(negedge clk);
    cabac_bins = 3'($urandom_range(0, 4));
    cabac_busy = 1'($urandom());
    bin_total += int'(cabac_bins);
    busy_total += int'(cabac_busy);
  end
  @(negedge clk);
  cabac_bins = 0;
  cabac_busy = 0;
  expect_reg(R_PERF + 16'h08, '1, 37, "PERF_CTUS");
  expect_reg(R_PERF + 16'h10, '1, 32'(bin_total), "PERF_BINS");
  expect_reg(R_PERF + 16'h18, '1, 32'(busy_total), "PERF_CABAC_BUSY");
  // the carry reaches the high half
  wr(R_PERF + 16'h10, 32'hFFFF_FFF0);
  wr(R_PERF + 16'h14, 32'h5);
  for (int n = 0; n < 10; n++) begin
    @(negedge clk);
    cabac_bins = 3'd4;
  end
  @(negedge clk);
  cabac_bins = 0;
  rd(R_PERF + 16'h10, lo);
  rd(R_PERF + 16'h14, hi);
  check({hi, lo} == {32'h5, 32'hFFFF_FFF0} + 64'd40, $sformatf(
        "PERF_BINS %08h_%08h after the carry", hi, lo));
  pulse_progress(0, 37, 1'b0, 1'b1);
  pulse_pic_info(0, DONE_DECODED);
  pulse_pic_done(0);
  wait_for(1, job_done_seen, "completion");
  check_completion(0);
endtask

// reset in mid-traffic
task automatic t_reset();
  logic refused;
  err_event_t e;
  set_contexts();
  wr(R_IRQ_ENABLE, 32'h3F);
  wr(R_CTRL, 1);
  for (int i = 0; i < 5; i++) commit_job(i, 16'(i), refused);
  wait_started(0);
  pulse_pic_info(0, DONE_DECODED);
  stop_stimulus = 1'b0;
  fork
    begin
      for (int a = 0; a < 50 && !stop_stimulus; a++) pulse_progress(0, a, 1'b0, 1'b0);
    end
    begin
      for (int n = 0; n < 20 && !stop_stimulus; n++) raise_error(n % NUM_ERR_SRC, 0, ERR_BUS, e);
    end
    begin
      wait_cycles(37);
      @(negedge clk);
      stop_stimulus = 1'b1;
      rst_n = 1'b0;
      wait_cycles(2);
    end
  join
  progress_valid = 1'b0;
  err_valid      = '0;
  do_reset(4);
  progress_valid = 1'b0;
  err_valid      = '0;
  // everything is back at its reset value
  foreach (regs[i]) begin
    if (regs[i].access != ACC_WO) begin
      expect_reg(regs[i].addr, '1, regs[i].reset, {regs[i].name, " after reset"});
    end
  end
  check(!fe_job_valid && !hdr_job_valid && !irq, "outputs after reset");
  // and the queue works again
  t_completion();
endtask

// continuous traffic: the host commits and drains while the units finish jobs in random order
int unsigned comp_meets = 0;
int unsigned err_meets = 0;

always @(posedge clk) begin
  if (rst_n && u_dut.u_completions.push && u_dut.u_completions.pop) comp_meets++;
  if (rst_n && u_dut.u_err.u_fifo.push && u_dut.u_err.u_fifo.pop) err_meets++;
end

task automatic t_traffic();
  int   total;
  int   committed;
  int   completed;
  int   errors_expected;
  int   errors_seen;
  logic units_done;
  total = 120;
  committed = 0;
  completed = 0;
  errors_expected = 0;
  errors_seen = 0;
  units_done = 1'b0;
  host_delay = 1;
  set_contexts();
  wr(R_CTRL, 1);
  fork
    // host: commit when there is room, drain both FIFOs
    begin
      while (completed < total || errors_seen < errors_expected || !units_done) begin
        logic [31:0] status;
        logic refused;
        rd(R_STATUS, status);
        if (committed < total && !status[24] && $urandom_range(0, 2) == 0) begin
          commit_job($urandom_range(0, NUM_STREAMS - 1), 16'(committed), refused);
          check(!refused, "commit refused with room in the queue");
          committed++;
        end
        if (status[12:8] != 0) begin
          check_completion(completed);
          completed++;
        end
        if (status[22:16] != 0) begin
          err_rec_t got;
          logic valid;
          pop_error(got, valid);
          check(valid, "error record missing");
          if (err_expect.size() == 0) begin
            fail("error record without an event");
          end else begin
            err_rec_t want;
            want = err_expect.pop_front();
            check(got.w == want.w, $sformatf("error record %0d differs", errors_seen));
          end
          errors_seen++;
        end
      end
    end
    // units: each job gets its picture information, progress and an end, ends out of order
    begin
      int next;
      int open [$];
      next = 0;
      while (next < total || open.size() != 0) begin
        if (next < total && next < jobs.size() && jobs[next].started && open.size() < 8) begin
          err_event_t e;
          pulse_pic_info(next, DONE_DECODED);
          if ($urandom_range(0, 2) == 0) begin
            raise_error(ERR_SRC_CTU, next, ERR_CTU_BITS, e);
            err_expect.push_back(expected_error(ERR_SRC_CTU, next, e));
            errors_expected++;
          end
          pulse_progress(next, 0, 1'($urandom()), 1'b0);
          pulse_progress(next, 1, 1'b0, 1'b1);
          open.push_back(next);
          next++;
        end else if (open.size() != 0 && (open.size() >= 6 || next >= jobs.size() || !jobs[next].started) && $urandom_range(
                0, 1
            ) == 0) begin
          int k;
          k = $urandom_range(0, open.size() - 1);
          pulse_pic_done(open[k]);
          open.delete(k);
        end else begin
          wait_cycles(1);
        end
      end
      units_done = 1'b1;
    end
  join
  $display("completion push and pop met %0d times, error push and pop %0d times", comp_meets,
           err_meets);
  expect_reg(R_STATUS, '1, 0, "STATUS after the traffic");
endtask

// a pop write presented on this falling edge is performed on the second rising edge after it
task automatic timed_pop(input logic [15:0] addr);
  awvalid = 1'b1;
  awaddr  = addr;
  wvalid  = 1'b1;
  wdata   = 32'h1;
  wstrb   = 4'hF;
  check(awready && wready, "pop not taken at once");
  @(negedge clk);
  awvalid = 1'b0;
  wvalid  = 1'b0;
  bready  = 1'b1;
  while (!bvalid) @(negedge clk);
  check(bresp == 0, "pop response");
  @(negedge clk);
  bready = 1'b0;
endtask

// pops that meet pushes in the same cycle
task automatic t_meet();
  logic refused;
  int unsigned comp_before;
  int unsigned err_before;
  err_event_t e;
  set_contexts();
  wr(R_CTRL, 1);
  for (int i = 0; i < 4; i++) commit_job(i, 16'(100 + i), refused);
  for (int i = 0; i < 3; i++) begin
    wait_started(i);
    finish_job(i, DONE_DECODED);
  end
  wait_for(3, job_done_seen, "completions");
  wait_started(3);
  pulse_pic_info(3, DONE_DECODED);
  pulse_progress(3, 0, 1'b0, 1'b1);
  host_delay = 0;
  wait_cycles(4);

  // the completion of job 3 is pushed two rising edges after the record build starts
  comp_before = comp_meets;
  fork
    pulse_pic_done(3);
    begin
      while (!u_dut.u_jobs.comp_start) @(negedge clk);
      @(negedge clk);
      timed_pop(R_COMP_POP);
    end
  join
  wait_cycles(6);
  check(comp_meets == comp_before + 1, "the completion pop did not meet the push");
  expect_reg(R_STATUS, 32'h1F00, 32'h0300, "three completions after the meeting pop and push");
  for (int i = 1; i < 4; i++) check_completion(i);

  // an error event is pushed on the third rising edge after it is raised, here against a job still held
  commit_job(4, 16'd104, refused);
  wait_started(4);
  raise_error(ERR_SRC_HDR, 4, ERR_PARAM_SET, e);
  err_expect.push_back(expected_error(ERR_SRC_HDR, 4, e));
  raise_error(ERR_SRC_HDR, 4, ERR_PARAM_SET, e);
  err_expect.push_back(expected_error(ERR_SRC_HDR, 4, e));
  wait_cycles(6);
  err_before = err_meets;
  fork
    begin
      @(negedge clk);
      err_valid[ERR_SRC_DBF] = 1'b1;
      err[ERR_SRC_DBF]       = e;
      @(negedge clk);
      err_valid[ERR_SRC_DBF] = 1'b0;
    end
    begin
      @(negedge clk);
      @(negedge clk);
      timed_pop(R_ERR_POP);
    end
  join
  jobs[4].errors++;
  err_expect.push_back(expected_error(ERR_SRC_DBF, 4, e));
  void'(err_expect.pop_front());
  wait_cycles(6);
  check(err_meets == err_before + 1, "the error pop did not meet the push");
  expect_reg(R_STATUS, 32'h007F_0000, 32'h0002_0000,
             "two error records after the meeting pop and push");
  foreach (err_expect[i]) begin
    err_rec_t got;
    logic valid;
    pop_error(got, valid);
    check(got.w == err_expect[i].w, $sformatf("error record %0d after the meeting", i));
  end
  host_delay = 2;
endtask


// cycles from a job-limit expiry to its kill and to its record (written or counted as dropped)
localparam int unsigned HANDLED_CYCLES = 20000;

task automatic wait_kill(input int index, input longint unsigned expiry, input int prior);
  while (kill_log.size() == prior && cycle < expiry + HANDLED_CYCLES) @(negedge clk);
  check(kill_log.size() == prior + 1 && int'(kill_log[prior]) == jobs[index].slot, $sformatf(
        "job %0d: no kill within %0d cycles of its expiry", index, HANDLED_CYCLES));
  $display("job %0d: kill %0d cycles after the expiry", index, cycle - expiry);
endtask

// waits for the expiry's record in the FIFO, or for ERR_DROPPED to reach dropped_target when it is full
task automatic wait_record(input longint unsigned expiry, input int records_before,
                           input logic [31:0] dropped_target, input string what);
  logic [31:0] status, dropped;
  logic done;
  done = 1'b0;
  while (!done && cycle < expiry + HANDLED_CYCLES) begin
    rd(R_STATUS, status);
    rd(R_ERR_DROPPED, dropped);
    done = int'(status[22:16]) > records_before || dropped >= dropped_target;
  end
  check(done, $sformatf(
        "%s: no record and no drop within %0d cycles of the expiry", what, HANDLED_CYCLES));
  $display("%s: record written or dropped by %0d cycles after the expiry", what, cycle - expiry);
endtask

function automatic logic watchdog_record(input err_rec_t r, input int source, input int detail,
                                         input int index);
  return r.w[0][0] && r.w[0][4:1] == 4'(ERR_WATCHDOG) && r.w[0][31:24] == 8'(source)
         && r.w[0][23:16] == 8'(detail) && r.w[0][11:8] == jobs[index].w[0][3:0]
         && r.w[1] == {16'd0, jobs[index].w[0][31:16]};
endfunction

// a job-limit expiry in the front end with another stream's job queued behind it
task automatic t_limit_queued();
  logic refused;
  err_rec_t r;
  logic valid;
  longint unsigned expiry;
  int unsigned limit;
  limit = 3000;
  set_contexts();
  wr(R_CTU_LIMIT, 0);
  wr(R_JOB_LIMIT, limit);
  fe_accept = 0;
  commit_job(4, 16'h0A04, refused);
  commit_job(9, 16'h0B09, refused);
  wr(R_CTRL, 1);
  fe_accept = 100;
  wait_started(0);
  fe_accept = 0;
  expiry = jobs[0].start_cycle + longint'(limit);
  pulse_pic_info(0, DONE_DECODED);
  for (int a = 0; a < 3; a++) pulse_progress(0, a, 1'b0, 1'b0);
  check(!jobs[1].started, "the second job started while the front end held the first");
  wait_kill(0, expiry, 0);
  wait_record(expiry, 0, 1, "job limit in the front end");
  jobs[0].aborted = 1'b1;
  jobs[0].errors  = 1;
  pop_error(r, valid);
  check(watchdog_record(r, 12, 2, 0), $sformatf("job-limit record W0 %08h W1 %08h", r.w[0], r.w[1]
        ));

  // the front end drops the rest of the first job and takes the next one
  fe_accept = 100;
  for (int a = 3; a < 12; a++) pulse_progress(0, a, 1'b1, 1'b0);
  pulse_progress(0, 0, 1'b0, 1'b1);
  wait_started(1);
  pulse_pic_info(1, DONE_DECODED);
  for (int a = 0; a < 12; a++) pulse_progress(1, a, 1'b0, 1'b0);
  pulse_progress(1, 0, 1'b0, 1'b1);
  pulse_pic_done(0);
  pulse_pic_done(1);
  wait_for(2, job_done_seen, "completions");
  check_completion(0);
  check_completion(1);
  check(kill_log.size() == 1 && abort_log.size() == 0, "a kill or abort reached the job behind");
  expect_reg(R_STATUS, 32'h007F_0000, 0, "a record for the job behind");
  expect_reg(R_IRQ_STATUS, 32'h10, 32'h10, "WATCHDOG interrupt");
endtask

// a job-limit expiry in the back end while another stream's job is in the front end
task automatic t_limit_back();
  logic refused;
  err_rec_t r;
  logic valid;
  longint unsigned expiry;
  int unsigned limit;
  limit = 2500;
  set_contexts();
  wr(R_CTU_LIMIT, 0);
  wr(R_JOB_LIMIT, limit);
  fe_accept = 0;
  commit_job(6, 16'h0C06, refused);
  commit_job(11, 16'h0D0B, refused);
  wr(R_CTRL, 1);
  fe_accept = 100;
  wait_started(0);
  fe_accept = 0;
  expiry = jobs[0].start_cycle + longint'(limit);
  pulse_pic_info(0, DONE_DECODED);
  for (int a = 0; a < 4; a++) pulse_progress(0, a, 1'b0, 1'b0);
  pulse_progress(0, 0, 1'b0, 1'b1);
  // the next job enters the front end well after the first, so only the first expires
  while (cycle < jobs[0].start_cycle + 1200) @(negedge clk);
  fe_accept = 100;
  wait_started(1);
  check(expiry > jobs[1].start_cycle + 100 && jobs[1].start_cycle + longint'(limit) > expiry + 1000,
        "the test's timing does not put the second job in the front end at the expiry");
  pulse_pic_info(1, DONE_DECODED);
  pulse_progress(1, 0, 1'b0, 1'b0);
  while (cycle < expiry) @(negedge clk);
  wait_record(expiry, 0, 1, "job limit in the back end");
  pop_error(r, valid);
  check(watchdog_record(r, 12, 2, 0), $sformatf("back-end job-limit record W0 %08h", r.w[0]));
  jobs[0].errors = 1;
  check(kill_log.size() == 0 && abort_log.size() == 0, "kill or abort for a job in the back end");

  // the back end finishes the picture, and it completes as decoded
  wr(R_JOB_LIMIT, 0);
  pulse_pic_done(0);
  for (int a = 1; a < 4; a++) pulse_progress(1, a, 1'b0, 1'b0);
  pulse_progress(1, 0, 1'b0, 1'b1);
  pulse_pic_done(1);
  wait_for(2, job_done_seen, "completions");
  check_completion(0);
  check_completion(1);
  check(kill_log.size() == 0 && abort_log.size() == 0, "kill or abort after the expiry");
  expect_reg(R_STATUS, 32'h007F_0000, 0, "a record for the job in the front end");
endtask

// expiries of the job limit and of the CTU watchdog while the error FIFO is full
task automatic t_limit_full();
  logic refused;
  err_event_t e;
  err_rec_t r;
  logic valid;
  longint unsigned expiry;
  int unsigned limit;
  int errors_before;
  limit = 4000;
  set_contexts();
  wr(R_CTU_LIMIT, 0);
  wr(R_JOB_LIMIT, limit);
  wr(R_IRQ_ENABLE, 32'h14);
  fe_accept = 0;
  commit_job(2, 16'h0E02, refused);
  commit_job(13, 16'h0F0D, refused);
  wr(R_CTRL, 1);
  fe_accept = 100;
  wait_started(0);
  fe_accept = 0;
  expiry = jobs[0].start_cycle + longint'(limit);
  pulse_pic_info(0, DONE_DECODED);
  pulse_progress(0, 0, 1'b0, 1'b0);
  for (int n = 0; n < 64; n++) raise_error(ERR_SRC_CTU, 0, ERR_CTU_BITS, e);
  wait_cycles(10);
  expect_reg(R_STATUS, 32'h007F_0000, 32'h0040_0000, "STATUS with a full error FIFO");
  expect_reg(R_ERR_DROPPED, '1, 0, "ERR_DROPPED before the expiry");
  check(cycle + 200 < expiry, "the error FIFO was not full before the expiry");

  wait_kill(0, expiry, 0);
  wait_record(expiry, 64, 1, "job limit with a full error FIFO");
  expect_reg(R_ERR_DROPPED, '1, 1, "ERR_DROPPED after the expiry");
  expect_reg(R_IRQ_STATUS, 32'h14, 32'h14, "WATCHDOG and ERROR_DROPPED interrupts");
  check(irq, "o_irq low with WATCHDOG and ERROR_DROPPED enabled");
  expect_reg(R_STATUS, 32'h007F_0000, 32'h0040_0000, "the error FIFO after the dropped record");
  jobs[0].aborted = 1'b1;
  jobs[0].errors++;
  for (int a = 1; a < 8; a++) pulse_progress(0, a, 1'b1, 1'b0);
  pulse_progress(0, 0, 1'b0, 1'b1);
  pulse_pic_done(0);

  // a CTU watchdog expiry on the next job, the FIFO still full
  wr(R_JOB_LIMIT, 0);
  wr(R_CTU_LIMIT, 600);
  fe_accept = 100;
  wait_started(1);
  pulse_pic_info(1, DONE_DECODED);
  pulse_progress(1, 0, 1'b0, 1'b0);
  expiry = cycle + 600;
  while (abort_log.size() == 0 && cycle < expiry + HANDLED_CYCLES) @(negedge clk);
  check(abort_log.size() == 1 && int'(abort_log[0]) == jobs[1].slot,
        "no CTU abort with a full error FIFO");
  $display("CTU watchdog: abort %0d cycles after the expiry", longint'(cycle) - longint'(expiry));
  wait_record(expiry, 64, 2, "CTU watchdog with a full error FIFO");
  expect_reg(R_ERR_DROPPED, '1, 2, "ERR_DROPPED after the CTU watchdog");
  jobs[1].errors++;
  wr(R_CTU_LIMIT, 0);
  for (int a = 1; a < 8; a++) pulse_progress(1, a, 1'b1, 1'b0);
  pulse_progress(1, 0, 1'b0, 1'b1);
  pulse_pic_done(1);
  wait_for(2, job_done_seen, "completions");

  // the 64 records are the ones raised before the expiries
  for (int n = 0; n < 64; n++) begin
    pop_error(r, valid);
    check(valid && r.w[0][4:1] == 4'(ERR_CTU_BITS), $sformatf(
          "record %0d is not one raised before", n));
  end
  check_completion(0);
  check_completion(1);
endtask

// reset falling between clock edges clears every valid, ready and the interrupt at once
task automatic t_reset_between_edges();
  logic refused;
  int guard;
  set_contexts();
  wr(R_IRQ_ENABLE, 32'h8);
  for (int i = 0; i < 16; i++) begin
    commit_job(i, 16'(i), refused);
    check(!refused, $sformatf("commit %0d refused", i));
  end
  commit_job(3, 16'hBEEF, refused);
  check(refused, "commit into a full queue was accepted");
  wait_cycles(4);
  check(irq, "o_irq low with COMMIT_REFUSED pending and enabled");

  // a write and a read whose responses the host holds
  @(negedge clk);
  awvalid = 1'b1;
  awaddr  = R_PERF;
  wvalid  = 1'b1;
  wdata   = 32'h1234;
  while (awvalid || wvalid) begin
    logic aw_taken;
    logic w_taken;
    aw_taken = awvalid && awready;
    w_taken  = wvalid && wready;
    @(negedge clk);
    if (aw_taken) awvalid = 1'b0;
    if (w_taken) wvalid = 1'b0;
  end
  arvalid = 1'b1;
  araddr  = R_STATUS;
  while (!arready) @(negedge clk);
  @(negedge clk);
  arvalid = 1'b0;
  guard   = 0;
  while (!(bvalid && rvalid) && guard < 100) begin
    @(negedge clk);
    guard++;
  end
  check(bvalid && rvalid && irq, "responses held and interrupt pending before reset");

  // reset falls a quarter period after a rising edge
  @(posedge clk);
  #2;
  rst_n = 1'b0;
  #1;
  check(!bvalid, "o_s_axil_bvalid high while reset is low");
  check(!rvalid, "o_s_axil_rvalid high while reset is low");
  check(!irq, "o_irq high while reset is low");
  check(!(awready || wready || arready || fe_job_valid || hdr_job_valid || kill_valid || ctu_abort_valid
          || bounds_valid || conceal_query_ready || conceal_rsp_valid || job_done_valid),
        "a valid or ready output high while reset is low");
  do_reset(3);
  expect_reg(R_IRQ_STATUS, '1, 0, "IRQ_STATUS after reset");
  expect_reg(R_PERF, '1, 0, "PERF0 after reset");
  check(!irq && !bvalid && !rvalid, "outputs after reset");
endtask

// events of a job that reach nv_ctl with or after its finish are counted in its own completion and name it
task automatic pop_all_errors(ref err_rec_t records[$]);
  err_rec_t r;
  logic valid;
  records.delete();
  while (1) begin
    pop_error(r, valid);
    if (!valid) break;
    records.push_back(r);
  end
endtask

task automatic t_late_events();
  logic refused;
  err_event_t e;
  err_rec_t records[$];
  int unsigned done_before;
  set_contexts();
  wr(R_CTRL, 1);
  for (int i = 0; i < 4; i++) begin
    commit_job(i, 16'h0A00 + 16'(i), refused);
    check(!refused, "commit refused");
    wait_started(i);
    pulse_pic_info(i, DONE_DECODED);
    pulse_progress(i, 0, 1'b0, 1'b1);
  end

  // a unit's event in the cycle of the picture's end
  e            = '0;
  e.err_class  = ERR_BUS;
  e.job        = job_t'(jobs[0].slot);
  e.nal_offset = 32'h0A00;
  jobs[0].errors++;
  jobs[0].bus = 1'b1;
  @(negedge clk);
  err_valid[ERR_SRC_SAO] = 1'b1;
  err[ERR_SRC_SAO]       = e;
  pic_done_valid         = 1'b1;
  pic_done               = job_t'(jobs[0].slot);
  @(negedge clk);
  err_valid      = '0;
  pic_done_valid = 1'b0;

  // nv_axi's events, queued and lost, that reach nv_ctl after the picture's end
  done_before = job_done_seen;
  for (int i = 1; i < 3; i++) axi_err_busy[jobs[i].slot] = 1'b1;
  pulse_pic_done(1);
  pulse_pic_done(2);
  wait_cycles(40);
  check(job_done_seen == done_before + 1, "a job completed with an event in nv_axi");
  e            = '0;
  e.err_class  = ERR_BUS;
  e.job        = job_t'(jobs[1].slot);
  e.nal_offset = 32'h0A01;
  jobs[1].errors++;
  jobs[2].errors++;
  jobs[1].bus = 1'b1;
  jobs[2].bus = 1'b1;
  @(negedge clk);
  err_valid[ERR_SRC_AXI] = 1'b1;
  err[ERR_SRC_AXI]       = e;
  axi_err_lost           = 3'b100;
  axi_err_lost_job[2]    = job_t'(jobs[2].slot);
  @(negedge clk);
  err_valid    = '0;
  axi_err_lost = '0;
  axi_err_busy = '0;
  finish_job(3, DONE_DECODED);
  wait_for(done_before + 3, job_done_seen, "completions");
  for (int i = 0; i < 4; i++) check_completion(i);
  pop_all_errors(records);
  check(records.size() == 2, $sformatf("%0d records, expected 2", records.size()));
  foreach (records[k]) begin
    int index;
    index = int'(records[k].w[4][1:0]);
    check(records[k].w[1] == 32'h0A00 + 32'(index), $sformatf(
          "record of job %0d names tag %08h", index, records[k].w[1]));
  end
endtask

// a job-limit expiry about the time of the picture's end is either in the completion or not raised at all
task automatic t_limit_end();
  logic refused;
  err_rec_t records[$];
  int unsigned limit;
  int unsigned raised;
  int unsigned counted;
  limit = 300;
  set_contexts();
  wr(R_CTU_LIMIT, 0);
  wr(R_JOB_LIMIT, limit);
  wr(R_CTRL, 1);
  raised = 0;
  for (int trial = 0; trial < 48; trial++) begin
    int index;
    longint unsigned start;
    logic [31:0] w6;
    commit_job(trial % NUM_STREAMS, 16'h0C00 + 16'(trial), refused);
    index = jobs.size() - 1;
    check(!refused, "commit refused");
    wait_started(index);
    start = jobs[index].start_cycle;
    pulse_pic_info(index, DONE_DECODED);
    pulse_progress(index, 0, 1'b0, 1'b1);
    // the end sweeps the cycles around the expiry and its check
    while (cycle < start + limit - 16 + 2 * trial) @(negedge clk);
    pulse_pic_done(index);
    wait_for(jobs.size(), job_done_seen, "completions");
    wait_cycles(40);
    pop_all_errors(records);
    foreach (records[k]) begin
      check(records[k].w[0][4:1] == 4'(ERR_WATCHDOG) && records[k].w[0][23:16] == 8'd2
            && records[k].w[1] == 32'h0C00 + 32'(trial), $sformatf(
            "trial %0d: record W0 %08h W1 %08h", trial, records[k].w[0], records[k].w[1]));
    end
    rd(R_COMP_W0 + 16'd24, w6);
    jobs[index].errors = records.size();
    counted = w6[15:0];
    if (records.size() != 0) raised++;
    check(counted == records.size(), $sformatf(
          "trial %0d: end %0d cycles after the start, %0d records, COMP_W6 errors %0d", trial,
          limit - 16 + 2 * trial, records.size(), counted));
    check_completion(index);
  end
  $display("expiries recorded in %0d of 48 trials", raised);
  check(raised != 0 && raised != 48, "the sweep missed the expiry");
endtask

// every BUS event of a job, recorded or dropped anywhere, marks its picture damaged; other classes do not
task automatic t_bus_damage();
  logic refused;
  err_event_t e;
  set_contexts();
  wr(R_CTRL, 1);
  for (int i = 0; i < 5; i++) begin
    commit_job(i, 16'h0B00 + 16'(i), refused);
    check(!refused, "commit refused");
    wait_started(i);
    pulse_pic_info(i, DONE_DECODED);
    pulse_progress(i, 0, 1'b0, 1'b1);
  end

  // recorded: a reference read of nv_inter, and a syntax error that damages nothing
  raise_error(ERR_SRC_INTER, 0, ERR_BUS, e);
  raise_error(ERR_SRC_CTU, 1, ERR_SYNTAX_RANGE, e);

  // lost in nv_axi
  @(negedge clk);
  axi_err_lost        = 3'b010;
  axi_err_lost_job[1] = job_t'(jobs[2].slot);
  jobs[2].errors++;
  jobs[2].bus = 1'b1;
  @(negedge clk);
  axi_err_lost = '0;

  // dropped at a full source queue: two cycles of other events fill every queue, then nv_sao's BUS event of
  // job 4 finds its queue full
  for (int c = 0; c < 2; c++) begin
    @(negedge clk);
    for (int s = 0; s < NUM_ERR_SRC; s++) begin
      e             = '0;
      e.err_class   = ERR_CTU_BITS;
      e.job         = job_t'(jobs[3].slot);
      err_valid[s]  = 1'b1;
      err[s]        = e;
      jobs[3].errors++;
    end
  end
  @(negedge clk);
  err_valid             = '0;
  e                     = '0;
  e.err_class           = ERR_BUS;
  e.job                 = job_t'(jobs[4].slot);
  err_valid[ERR_SRC_SAO] = 1'b1;
  err[ERR_SRC_SAO]       = e;
  jobs[4].errors++;
  jobs[4].bus = 1'b1;
  @(negedge clk);
  err_valid = '0;
  wait_cycles(40);
  expect_reg(R_ERR_DROPPED, '1, 2, "ERR_DROPPED after a lost and an overflowing event");

  for (int i = 0; i < 5; i++) pulse_pic_done(i);
  wait_for(5, job_done_seen, "completions");
  for (int i = 0; i < 5; i++) check_completion(i);
endtask

// ERR_W2: 0 before the header parser derives the POC, then its POC, and the pic_info POC once that has come
task automatic pulse_hdr_poc(input int index, input logic [31:0] poc);
  @(negedge clk);
  hdr_poc_valid = 1'b1;
  hdr_poc.job   = job_t'(jobs[index].slot);
  hdr_poc.poc   = poc;
  @(negedge clk);
  hdr_poc_valid = 1'b0;
endtask

task automatic t_error_poc();
  logic refused;
  err_event_t e;
  err_rec_t r;
  logic valid;
  logic [31:0] expect_poc[$];
  set_contexts();
  wr(R_CTRL, 1);
  commit_job(2, 16'h0D00, refused);
  commit_job(3, 16'h0D01, refused);
  wait_started(0);
  wait_started(1);

  raise_error(ERR_SRC_HDR, 0, ERR_SLICE_ORDER, e);
  expect_poc.push_back(0);
  pulse_hdr_poc(0, 32'd2);
  pulse_hdr_poc(1, 32'd7);
  raise_error(ERR_SRC_HDR, 0, ERR_REF_MISSING, e);
  expect_poc.push_back(2);
  raise_error(ERR_SRC_CTU, 1, ERR_CTU_BITS, e);
  expect_poc.push_back(7);
  // a picture concealed whole reports another POC, which the later records keep
  pulse_pic_info(0, DONE_DECODED);
  pulse_hdr_poc(0, 32'd40);
  raise_error(ERR_SRC_SAO, 0, ERR_BUS, e);
  expect_poc.push_back(jobs[0].info.poc);
  // a new job in a slot starts again from 0
  finish_job(0, DONE_DECODED);
  finish_job(1, DONE_DECODED);
  wait_for(2, job_done_seen, "completions");
  check_completion(0);
  check_completion(1);
  for (int i = 2; i < 16; i++) begin
    commit_job(4, 16'h0D00 + 16'(i), refused);
    wait_started(i);
    finish_job(i, DONE_SKIPPED);
  end
  wait_for(16, job_done_seen, "completions");
  for (int i = 2; i < 16; i++) check_completion(i);
  commit_job(5, 16'h0D10, refused);
  wait_started(16);
  check(jobs[16].slot == jobs[0].slot, "the test expected slot reuse");
  raise_error(ERR_SRC_HDR, 16, ERR_PARAM_SET, e);
  expect_poc.push_back(0);
  wait_cycles(20);
  foreach (expect_poc[k]) begin
    pop_error(r, valid);
    check(valid && r.w[2] == expect_poc[k], $sformatf("record %0d: ERR_W2 %0d, expected %0d", k, r.w[2],
                                                      expect_poc[k]));
  end
endtask

task automatic run_test(input string name);
  case (name)
    "regs":          t_regs();
    "first_access":  t_first_access();
    "queue":         t_queue();
    "completion":    t_completion();
    "errors":        t_errors();
    "irq":           t_irq();
    "watchdog_held": t_watchdog_held();
    "job_limit":     t_job_limit();
    "conceal":       t_conceal();
    "perf":          t_perf();
    "reset":         t_reset();
    "traffic":       t_traffic();
    "meet":          t_meet();
    "limit_queued":  t_limit_queued();
    "limit_back":    t_limit_back();
    "limit_full":    t_limit_full();
    "reset_between_edges": t_reset_between_edges();
    "late_events":   t_late_events();
    "limit_end":     t_limit_end();
    "bus_damage":    t_bus_damage();
    "error_poc":     t_error_poc();
    default:         fail({"unknown test ", name});
  endcase
endtask
