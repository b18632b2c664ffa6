module tb_nv_cabac;
  import nv_pkg::*;
  import cabac_enc_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int HEADER_BITS_MAX = 6;

  logic clk;
  logic rst_n;

  ring_port_t dring;
  ring_ctl_t  dring_ctl;
  bin_req_t   ctu_req;
  bin_req_t   resid_req;
  bin_rsp_t   ctu_rsp;
  bin_rsp_t   resid_rsp;
  logic       busy;
  logic [2:0] bins_out;

  nv_cabac dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_dring(dring),
    .o_dring_ctl(dring_ctl),
    .i_ctu_bin_req(ctu_req),
    .o_ctu_bin_rsp(ctu_rsp),
    .i_resid_bin_req(resid_req),
    .o_resid_bin_rsp(resid_rsp),
    .i_held(1'b0),
    .o_busy(busy),
    .o_bins(bins_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // one request of the expected trace
  class op_rec;
    bin_op_e op;
    bit      dep;
    int      ctx0;
    int      ctx1;
    int      count;
    int      qp;
    int      itype;
    int      value;
    int      rcount;
    bit      check_value = 1;
    bit      error;
    int      error_class = -1;
    int      pos = -1;
    int      nal;
    bit      check_ctx;
    int      exp_range = -1;
    bit      ctu_end;
    int      exp_state [NUM_CTX];
    int      exp_mps [NUM_CTX];
  endclass

  class nal_rec;
    byte unsigned data [$];
    bit           epb [$];
    int           start_bit;
  endclass

  op_rec        ops [$];
  nal_rec       nals [$];
  cabac_encoder enc;

  string test_name;
  int    errors;
  int    expected_bins;
  int    seen_bins;
  bit    throttle;
  bit    use_gaps;

  // trace generation with the testbench encoder
  int cur_nal;
  int nal_bits_base;

  function automatic op_rec new_op(bin_op_e op);
    op_rec r;
    r = new();
    r.op = op;
    r.nal = cur_nal;
    r.count = 1;
    r.rcount = 1;
    ops.push_back(r);
    return r;
  endfunction

  function automatic void snapshot(op_rec r);
    r.check_ctx = 1;
    r.exp_state = enc.state;
    r.exp_mps = enc.mps;
  endfunction

  function automatic int out_pos();
    return nal_bits_base + enc.out.size();
  endfunction

  function automatic void gen_regular(int ctx, bit bin, bit dep, int ctx0, int ctx1);
    op_rec r;
    r = new_op(BIN_REGULAR);
    r.dep = dep;
    // with dep set, ctx0 is requested after a previous 0 and ctx1 after a previous 1
    r.ctx0 = dep ? ctx0 : ctx;
    r.ctx1 = dep ? ctx1 : ctx;
    r.value = bin;
    enc.encode_decision(ctx, bin);
    expected_bins++;
  endfunction

  // most bins follow the MPS, some are coin flips so that states near 0 see LPS bins
  function automatic bit biased_bin(int ctx);
    if ($urandom_range(0, 3) == 0) return $urandom_range(0, 1);
    return ($urandom_range(0, 99) < 85) ? enc.mps[ctx][0] : !enc.mps[ctx][0];
  endfunction

  // greater1Ctx update of 9.3.4.2.6 within a sub-block
  function automatic int g_after(int g, bit bin);
    if (g == 0 || bin) return 0;
    return g + 1;
  endfunction

  function automatic int g_ctx(int base, int g);
    return base + (g > 3 ? 3 : g);
  endfunction

  // greater-1 flags: the context of each flag depends on the flag before it
  function automatic void gen_greater1_chain(int length);
    int base;
    int g;
    int g_prev;
    base = CTX_GREATER1 + 4 * $urandom_range(0, 5);
    g = 1;
    g_prev = 1;
    for (int i = 0; i < length; i++) begin
      int ctx;
      bit bin;
      ctx = g_ctx(base, g);
      bin = biased_bin(ctx);
      if (i == 0) gen_regular(ctx, bin, 0, ctx, ctx);
      else gen_regular(ctx, bin, 1, g_ctx(base, g_after(g_prev, 0)), g_ctx(base, g_after(g_prev, 1)));
      g_prev = g;
      g = g_after(g, bin);
    end
  endfunction

  function automatic void gen_bypass(int n);
    op_rec r;
    int v;
    r = new_op(BIN_BYPASS);
    r.count = n;
    r.rcount = n;
    v = $urandom_range(0, (1 << n) - 1);
    r.value = v;
    for (int i = n - 1; i >= 0; i--) enc.encode_bypass((v >> i) & 1);
    expected_bins += n;
  endfunction

  function automatic void gen_bypass_value(int n, int v);
    op_rec r;
    r = new_op(BIN_BYPASS);
    r.count = n;
    r.rcount = n;
    r.value = v;
    for (int i = n - 1; i >= 0; i--) enc.encode_bypass((v >> i) & 1);
    expected_bins += n;
  endfunction

  function automatic void gen_unary(int n);
    op_rec r;
    int ones;
    int decoded;
    int v;
    r = new_op(BIN_BYPASS_UNARY);
    r.count = n;
    ones = $urandom_range(0, n);
    decoded = ones < n ? ones + 1 : n;
    v = 0;
    for (int i = 0; i < decoded; i++) begin
      bit b;
      b = i < ones;
      v = (v << 1) | b;
      enc.encode_bypass(b);
    end
    r.value = v;
    r.rcount = decoded;
    expected_bins += decoded;
  endfunction

  function automatic void gen_terminate(bit bin);
    op_rec r;
    r = new_op(BIN_TERMINATE);
    r.value = bin;
    enc.encode_terminate(bin);
    if (bin) r.pos = out_pos();
    expected_bins++;
  endfunction

  function automatic void gen_align(bit ones);
    op_rec r;
    r = new_op(BIN_ALIGN);
    r.check_value = 0;
    if (ones && enc.out.size() % 8 != 0) begin
      while (enc.out.size() % 8 != 0) enc.write_bit(1);
      r.error = 1;
      r.error_class = ERR_SYNTAX_RANGE;
    end else begin
      enc.align_zero();
    end
    r.pos = out_pos();
  endfunction

  function automatic void gen_init_engine();
    op_rec r;
    enc.start();
    r = new_op(BIN_INIT_ENGINE);
    r.check_value = 0;
    r.pos = out_pos() + 9;
  endfunction

  function automatic void gen_init_ctx();
    op_rec r;
    r = new_op(BIN_INIT_CTX);
    r.qp = $urandom_range(0, 63);
    if ($urandom_range(0, 9) == 0) r.qp = 7'h7f & -$urandom_range(1, 12);
    r.itype = $urandom_range(0, 2);
    r.check_value = 0;
    enc.init_contexts(r.qp >= 64 ? r.qp - 128 : r.qp, r.itype);
    snapshot(r);
  endfunction

  function automatic void gen_init_ctx_at(int qp, int itype);
    op_rec r;
    r = new_op(BIN_INIT_CTX);
    r.qp = qp & 8'h7f;
    r.itype = itype;
    r.check_value = 0;
    enc.init_contexts(qp, itype);
    snapshot(r);
  endfunction

  function automatic void gen_ctx_op(bin_op_e op);
    op_rec r;
    r = new_op(op);
    r.check_value = 0;
    unique case (op)
      BIN_SAVE_WPP: enc.save_wpp();
      BIN_LOAD_WPP: enc.load_wpp();
      BIN_SAVE_DEP: enc.save_dep();
      BIN_LOAD_DEP: enc.load_dep();
      default: ;
    endcase
    snapshot(r);
  endfunction

  // pcm_flag, alignment, raw samples and re-initialization
  function automatic void gen_pcm(bit bad_align);
    int total;
    gen_terminate(1);
    gen_align(bad_align);
    total = 0;
    for (int i = 0; i < 8 || total % 8 != 0; i++) begin
      op_rec r;
      int n;
      int v;
      n = $urandom_range(1, 16);
      v = $urandom_range(0, (1 << n) - 1);
      r = new_op(BIN_RAW);
      r.count = n;
      r.rcount = n;
      r.value = v;
      enc.put_raw(v, n);
      total += n;
      r.pos = out_pos();
    end
    gen_init_engine();
  endfunction

  function automatic void gen_bins(int items, bit pcm, bit wpp_save);
    int save_at;
    save_at = wpp_save ? $urandom_range(0, items - 1) : -1;
    for (int i = 0; i < items; i++) begin
      int pick;
      if (i == save_at) gen_ctx_op(BIN_SAVE_WPP);
      pick = $urandom_range(0, 99);
      if (pick < 40) begin
        int ctx;
        ctx = $urandom_range(0, NUM_CTX - 1);
        gen_regular(ctx, biased_bin(ctx), 0, ctx, ctx);
      end else if (pick < 60) begin
        gen_greater1_chain($urandom_range(1, 8));
      end else if (pick < 75) begin
        gen_bypass($urandom_range(1, 4));
      end else if (pick < 88) begin
        gen_unary($urandom_range(1, 4));
      end else if (pick < 95) begin
        gen_terminate(0);
      end else if (pick < 97 && pcm) begin
        gen_pcm(0);
      end else begin
        int ctx;
        ctx = $urandom_range(0, NUM_CTX - 1);
        for (int k = 0; k < 6; k++) gen_regular(ctx, biased_bin(ctx), 0, ctx, ctx);
      end
    end
  endfunction

  function automatic void begin_nal();
    nal_rec n;
    n = new();
    nals.push_back(n);
    cur_nal = nals.size() - 1;
    enc.out.delete();
    nal_bits_base = 8 * (2 + $urandom_range(0, HEADER_BITS_MAX));
    n.start_bit = nal_bits_base;
  endfunction

  function automatic void end_nal(int zero_words, bit junk);
    nal_rec n;
    n = nals[cur_nal];
    for (int i = 0; i < nal_bits_base / 8; i++) n.data.push_back(8'($urandom_range(0, 255)));
    if (junk) begin
      enc.put_raw(8'h5a, 8);
    end
    for (int i = 0; i < zero_words; i++) enc.put_raw(0, 16);
    for (int i = 0; i < enc.out.size(); i += 8) begin
      byte unsigned b;
      b = 0;
      for (int k = 0; k < 8; k++) b = (b << 1) | enc.out[i + k];
      n.data.push_back(b);
    end
    for (int i = 0; i < n.data.size(); i++) n.epb.push_back(i > 2 && $urandom_range(0, 49) == 0);
  endfunction

  function automatic void gen_finish(bit expect_error);
    op_rec r;
    r = new_op(BIN_FINISH);
    r.check_value = 0;
    r.error = expect_error;
    if (expect_error) r.error_class = ERR_RBSP_LEFTOVER;
  endfunction

  // one slice segment: substreams with WPP storage and synchronization
  function automatic void gen_segment(bit dependent, int substreams, bit one_ctu_wide, int items, bit pcm,
                                      bit save_dep);
    bit wpp_saved;
    begin_nal();
    if (dependent) gen_ctx_op(BIN_LOAD_DEP);
    else gen_init_ctx();
    wpp_saved = 0;
    for (int k = 0; k < substreams; k++) begin
      if (k > 0) begin
        if (wpp_saved && !one_ctu_wide) gen_ctx_op(BIN_LOAD_WPP);
        else gen_init_ctx();
      end
      gen_init_engine();
      gen_bins(items, pcm, substreams > 1 && !one_ctu_wide);
      if (substreams > 1 && !one_ctu_wide) wpp_saved = 1;
      if (k < substreams - 1) begin
        gen_terminate(1);
        gen_align(0);
      end
    end
    gen_terminate(1);
    if (save_dep) gen_ctx_op(BIN_SAVE_DEP);
    enc.align_zero();
    gen_finish(0);
    end_nal($urandom_range(0, 2), 0);
  endfunction

  // error cases: each NAL unit is finished, so the ring moves on
  function automatic void gen_error_cases();
    op_rec r;

    // ivlOffset of 511 at initialization
    begin_nal();
    gen_init_ctx();
    enc.put_raw(9'h1ff, 9);
    enc.put_raw(0, 7);
    r = new_op(BIN_INIT_ENGINE);
    r.check_value = 0;
    r.error = 1;
    r.error_class = ERR_CABAC_OFFSET;
    r.pos = out_pos() - 7;
    gen_finish(0);
    end_nal(0, 0);

    // data after the trailing bits
    begin_nal();
    gen_init_ctx();
    gen_init_engine();
    gen_bins(20, 0, 0);
    gen_terminate(1);
    enc.align_zero();
    gen_finish(1);
    end_nal(1, 1);

    // a one in the PCM alignment bits
    begin_nal();
    gen_init_ctx();
    gen_init_engine();
    gen_bins(10, 0, 0);
    for (int t = 0; t < 4; t++) begin
      gen_pcm(1);
      gen_bins(4, 0, 0);
    end
    gen_terminate(1);
    enc.align_zero();
    gen_finish(0);
    end_nal(0, 0);

    // the NAL unit ends inside a raw read
    begin_nal();
    gen_init_ctx();
    gen_init_engine();
    gen_bins(10, 0, 0);
    gen_terminate(1);
    gen_align(0);
    enc.put_raw(16'hbeef, 16);
    enc.put_raw(8'h3c, 8);
    r = new_op(BIN_RAW);
    r.count = 16;
    r.rcount = 16;
    r.value = 16'hbeef;
    r.pos = out_pos() - 8;
    r = new_op(BIN_RAW);
    r.count = 16;
    r.rcount = 16;
    r.value = 16'h3c00;
    r.error = 1;
    r.pos = out_pos();
    gen_finish(0);
    end_nal(0, 0);
  endfunction

  // ivlOffset of 510 read by an initialization that ends exactly at the end of its NAL unit: the read is whole,
  // so the class is CABAC_OFFSET and not TRUNCATED; a raw read of 7 bits puts the initialization off the byte
  function automatic void gen_offset_at_end();
    op_rec r;
    begin_nal();
    gen_init_ctx();
    r = new_op(BIN_RAW);
    r.count = 7;
    r.rcount = 7;
    r.value = 7'h35;
    enc.put_raw(7'h35, 7);
    r.pos = out_pos();
    enc.put_raw(9'h1fe, 9);
    r = new_op(BIN_INIT_ENGINE);
    r.check_value = 0;
    r.error = 1;
    r.error_class = ERR_CABAC_OFFSET;
    r.pos = out_pos();
    gen_finish(0);
    end_nal(0, 0);
  endfunction

  // ring model of the data port
  int  ring_nal;
  int  ring_ptr;
  int  ring_arrived;
  int  ring_gap;

  function automatic int removed_before(int nal, int ptr);
    int c;
    c = 0;
    for (int i = 0; i <= ptr / 8 && i < nals[nal].epb.size(); i++) c += nals[nal].epb[i];
    return c;
  endfunction

  always_comb begin
    dring = '0;
    if (ring_nal < nals.size() && ring_gap == 0) begin
      int size_bits;
      size_bits = 8 * ring_arrived;
      dring.valid = 1'b1;
      dring.nal_end = ring_arrived == nals[ring_nal].data.size();
      dring.avail = 6'(size_bits - ring_ptr > 32 ? 32 : (size_bits > ring_ptr ? size_bits - ring_ptr : 0));
      for (int k = 0; k < 32; k++) begin
        int p;
        p = ring_ptr + k;
        // bits beyond avail carry junk, which the design must ignore
        if (p < size_bits) dring.window[31-k] = nals[ring_nal].data[p/8][7 - p%8];
        else dring.window[31-k] = k[0];
      end
      dring.bit_pos = 32'(ring_ptr);
      dring.removed = 32'(removed_before(ring_nal, ring_ptr));
      dring.nal_offset = 32'(1000 * ring_nal);
      dring.nal_type = 6'd1;
      dring.temporal_id_plus1 = 3'd1;
      dring.job = '0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_nal <= 0;
      ring_ptr <= nals.size() > 0 ? nals[0].start_bit : 0;
      ring_arrived <= 0;
      ring_gap <= 0;
    end else begin
      if (ring_gap > 0) ring_gap <= ring_gap - 1;
      if (dring.valid) begin
        if (dring_ctl.advance > dring.avail) begin
          $error("advance %0d beyond avail %0d", dring_ctl.advance, dring.avail);
          errors++;
        end
        if (dring_ctl.done) begin
          ring_nal <= ring_nal + 1;
          ring_ptr <= ring_nal + 1 < nals.size() ? nals[ring_nal + 1].start_bit : 0;
          ring_arrived <= 0;
          ring_gap <= use_gaps ? $urandom_range(0, 3) : 0;
        end else begin
          ring_ptr <= ring_ptr + dring_ctl.advance;
        end
      end
      if (!dring_ctl.done && ring_nal < nals.size()) begin
        int remaining;
        int step;
        remaining = nals[ring_nal].data.size() - ring_arrived;
        step = $urandom_range(0, 3);
        if (throttle) ring_arrived <= ring_arrived + (step < remaining ? step : remaining);
        else ring_arrived <= nals[ring_nal].data.size();
      end
    end
  end

  // requester: next request chosen with the returned bin before the clock edge
  int       op_idx;
  bin_req_t req_r;
  bit       port_resid_r;
  int       idle_r;
  int       cycle;

  assign ctu_req   = port_resid_r ? '0 : req_r;
  assign resid_req = port_resid_r ? req_r : '0;

  function automatic bin_req_t make_req(op_rec r, bit prev_bin);
    bin_req_t q;
    q = '0;
    q.valid = 1'b1;
    q.op = r.op;
    q.ctx = CTX_IDX_W'(r.dep ? (prev_bin ? r.ctx1 : r.ctx0) : r.ctx0);
    q.count = 5'(r.count);
    q.slice_qp = QP_W'(r.qp);
    q.init_type = 2'(r.itype);
    return q;
  endfunction

  task automatic check_rsp(op_rec r, bin_rsp_t rsp, int pos_before, int removed);
    int mask;
    mask = (1 << r.rcount) - 1;
    if (r.check_value && (int'(rsp.value) & mask) != r.value) begin
      $error("op %0d (%s ctx %0d): value %0h, expected %0h", op_idx, r.op.name(), req_r.ctx, rsp.value, r.value);
      errors++;
    end
    if ((r.op == BIN_BYPASS_UNARY || r.op == BIN_BYPASS || r.op == BIN_RAW) && int'(rsp.count) != r.rcount) begin
      $error("op %0d (%s): count %0d, expected %0d", op_idx, r.op.name(), rsp.count, r.rcount);
      errors++;
    end
    if (rsp.error != r.error) begin
      $error("op %0d (%s): error %0b, expected %0b", op_idx, r.op.name(), rsp.error, r.error);
      errors++;
    end
    if (r.error && r.error_class >= 0 && int'(rsp.value[3:0]) != r.error_class) begin
      $error("op %0d (%s): error class %0d, expected %0d", op_idx, r.op.name(), rsp.value[3:0], r.error_class);
      errors++;
    end
    if (r.pos >= 0 && int'(rsp.bit_pos) != r.pos) begin
      $error("op %0d (%s): bit_pos %0d, expected %0d", op_idx, r.op.name(), rsp.bit_pos, r.pos);
      errors++;
    end
    if (r.pos >= 0 && int'(rsp.escaped_pos) != r.pos / 8 + removed) begin
      $error("op %0d (%s): escaped_pos %0d, expected %0d", op_idx, r.op.name(), rsp.escaped_pos, r.pos / 8 + removed);
      errors++;
    end
    if (r.nal != ring_nal) begin
      $error("op %0d (%s): completed on NAL unit %0d, expected %0d", op_idx, r.op.name(), ring_nal, r.nal);
      errors++;
    end
    if (r.op == BIN_FINISH && !dring_ctl.done) begin
      $error("op %0d: BIN_FINISH completed without giving the NAL unit back", op_idx);
      errors++;
    end
  endtask

  // contexts after a whole-set operation, and the updated one after each regular bin
  op_rec pending_ctx_check;
  int    pending_range = -1;

  // cycles and bins of each CTU of a model replay, from one end_of_slice_segment_flag to the next
  int ctu_start_cycle = 0;
  int ctu_start_bins = 0;
  int worst_ctu_cycles = 0;
  int worst_ctu_bins = 0;
  int ctu_count = 0;
  int    pending_regular_ctx;
  int    pending_regular_state;
  int    pending_regular_mps;

  always @(posedge clk) begin
    if (!rst_n) begin
      // the first request is already presented while the design is in reset
      op_idx <= 0;
      req_r <= ops.size() > 0 ? make_req(ops[0], 1'b0) : '0;
      port_resid_r <= 1'b0;
      if (ctu_rsp.ack || resid_rsp.ack || dring_ctl.advance != '0 || dring_ctl.done) begin
        $error("the design completed a request or moved the ring during reset");
        errors++;
      end
      idle_r <= 0;
      pending_ctx_check = null;
      pending_regular_ctx = -1;
    end else begin
      bin_rsp_t rsp;
      bit       acked;
      cycle <= cycle + 1;
      if (pending_ctx_check != null) begin
        for (int c = 0; c < NUM_CTX; c++) begin
          if (dut.u_ctx.ctx_r[c].state != pending_ctx_check.exp_state[c] ||
              dut.u_ctx.ctx_r[c].mps != pending_ctx_check.exp_mps[c][0]) begin
            $error("context %0d after %s: state %0d mps %0d, expected %0d %0d", c, pending_ctx_check.op.name(),
                   dut.u_ctx.ctx_r[c].state, dut.u_ctx.ctx_r[c].mps, pending_ctx_check.exp_state[c],
                   pending_ctx_check.exp_mps[c]);
            errors++;
            break;
          end
        end
        pending_ctx_check = null;
      end
      if (pending_range >= 0 && int'(dut.range_r) != pending_range) begin
        $error("op %0d: ivlCurrRange %0d, the model has %0d", op_idx - 1, dut.range_r, pending_range);
        errors++;
      end
      pending_range = -1;
      if (dut.live_r && !(dut.range_r >= 256 && dut.range_r <= 510 && dut.offset_r < dut.range_r)) begin
        $error("engine invariant broken: range %0d offset %0d", dut.range_r, dut.offset_r);
        errors++;
      end
      seen_bins += int'(bins_out);

      rsp = port_resid_r ? resid_rsp : ctu_rsp;
      acked = req_r.valid && rsp.ack;
      if ((port_resid_r ? ctu_rsp.ack : resid_rsp.ack)) begin
        $error("ack on the idle requester port");
        errors++;
      end
      if (acked && $test$plusargs("trace")) begin
        $display("%0t op %0d %s ctx %0d count %0d -> value %0h count %0d err %0b pos %0d | ring avail %0d end %0b ptr %0d live %0b range %0d offset %0d",
                 $time, op_idx, ops[op_idx].op.name(), req_r.ctx, req_r.count, rsp.value, rsp.count, rsp.error,
                 rsp.bit_pos, dring.avail, dring.nal_end, ring_ptr, dut.live_r, dut.range_r, dut.offset_r);
      end
      if (acked) begin
        check_rsp(ops[op_idx], rsp, int'(dring.bit_pos), int'(dring.removed));
        if (ops[op_idx].check_ctx) pending_ctx_check = ops[op_idx];
        pending_range = ops[op_idx].exp_range;
        if (ops[op_idx].ctu_end) begin
          ctu_count++;
          if (cycle - ctu_start_cycle > worst_ctu_cycles) begin
            worst_ctu_cycles = cycle - ctu_start_cycle;
            worst_ctu_bins = seen_bins - ctu_start_bins;
          end
          ctu_start_cycle = cycle + 1;
          ctu_start_bins = seen_bins;
        end
        op_idx <= op_idx + 1;
      end
      if (acked || (!req_r.valid && op_idx < ops.size())) begin
        int next;
        next = acked ? op_idx + 1 : op_idx;
        if (next < ops.size() && !(use_gaps && $urandom_range(0, 7) == 0 && !ops[next].dep)) begin
          req_r <= make_req(ops[next], rsp.value[0]);
          port_resid_r <= $urandom_range(0, 1);
        end else begin
          req_r <= '0;
        end
      end
    end
  end

  // scenario
  initial begin
    int seed_items;
    errors = 0;
    expected_bins = 0;
    seen_bins = 0;
    cycle = 0;
    enc = new();
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";

    build_scenario(test_name);

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // reset in mid-traffic, then a new scenario from the first cycle after it
    if (test_name == "reset") begin
      wait (op_idx >= ops.size() / 2);
      @(negedge clk);
      rst_n = 1'b0;
      ops.delete();
      nals.delete();
      enc = new();
      expected_bins = 0;
      build_scenario("mixed");
      repeat (3) @(negedge clk);
      seen_bins = 0;
      rst_n = 1'b1;
    end

    fork
      begin
        wait (op_idx == ops.size() && ring_nal == nals.size());
        repeat (4) @(posedge clk);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog: op %0d of %0d, NAL unit %0d of %0d", op_idx, ops.size(), ring_nal, nals.size());
        if (op_idx < ops.size()) $display("stuck on %s count %0d, request valid %0b op %s, ring valid %0b avail %0d end %0b ptr %0d arrived %0d of %0d",
                                          ops[op_idx].op.name(), ops[op_idx].count, req_r.valid, req_r.op.name(), dring.valid, dring.avail,
                                          dring.nal_end, ring_ptr, ring_arrived, ring_nal < nals.size() ? nals[ring_nal].data.size() : -1);
        errors++;
      end
    join_any
    disable fork;

    if (seen_bins != expected_bins) begin
      $error("o_bins counted %0d bins, expected %0d", seen_bins, expected_bins);
      errors++;
    end
    $display("%0d requests, %0d bins, %0d NAL units in %0d cycles", ops.size(), expected_bins, nals.size(), cycle);
    if (ctu_count > 0) begin
      $display("worst CTU %0d cycles for %0d bins, of %0d CTUs", worst_ctu_cycles, worst_ctu_bins, ctu_count);
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // replay of the reference model's bins of one clip (bins.txt and slices.txt of nv_model --dump). The model
  // gives every bin and ivlCurrRange after it, the testbench encoder writes the slice data, and the WPP and
  // dependent-slice storage points, which the dump leaves out, follow clause 9.3.2 from the slice structure.
  typedef struct {
    int op;
    int a;
    int b;
    int range;
  } model_step_t;

  typedef struct {
    int ts;
    bit dependent;
    int width_ctbs;
    bit sync;
    bit tiles;
    bit pcm;
  } model_segment_t;

  function automatic void split_words(string line, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] == " " || line[i] == "\n" || line[i] == "\t") begin
        if (start >= 0) words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit read_model(string dir, ref model_step_t steps[$], ref model_segment_t segs[$]);
    int fd;
    string line;
    string words[$];
    model_segment_t pic;
    fd = $fopen({dir, "/slices.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/slices.txt: run make top-model-refs first", dir);
      return 0;
    end
    pic = '{default: 0};
    while ($fgets(line, fd)) begin
      split_words(line, words);
      if (words.size() > 45 && words[0] == "pic") begin
        pic.width_ctbs = words[5].atohex();
        pic.pcm = words[16].atohex() != 0;
        pic.sync = words[38].atohex() != 0;
        pic.tiles = words[44].atohex() != 0;
      end else if (words.size() > 4 && words[0] == "slice") begin
        model_segment_t seg;
        seg = pic;
        seg.ts = words[2].atohex();
        seg.dependent = words[4].atohex() != 0;
        segs.push_back(seg);
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/bins.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/bins.txt: run make top-model-refs first", dir);
      return 0;
    end
    while ($fgets(line, fd)) begin
      model_step_t st;
      int offset;
      if ($sscanf(line, "%h %h %h %h %h", st.op, st.a, st.b, st.range, offset) != 5) begin
        $error("unparsed line in %s/bins.txt: %s", dir, line);
        $fclose(fd);
        return 0;
      end
      steps.push_back(st);
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic void build_model(string dir);
    model_step_t    steps[$];
    model_segment_t segs[$];
    model_segment_t seg;
    int  i;
    int  seg_idx;
    int  ts;
    bit  in_segment;
    bit  eos_zero;
    bit  subset_end;
    bit  pcm_end;
    bit  after_init;
    op_rec r;
    if (!read_model(dir, steps, segs)) begin
      errors++;
      return;
    end
    seg_idx = -1;
    in_segment = 0;
    eos_zero = 0;
    subset_end = 0;
    pcm_end = 0;
    after_init = 0;
    i = 0;
    while (i < steps.size()) begin
      model_step_t st;
      st = steps[i];
      if (!in_segment) begin
        seg_idx++;
        if (seg_idx >= segs.size()) begin
          $error("the bins of %s run past its %0d slice segments", dir, segs.size());
          errors++;
          return;
        end
        seg = segs[seg_idx];
        if (seg.tiles && seg.sync) begin
          $error("%s: tiles with WPP are not replayed", dir);
          errors++;
          return;
        end
        begin_nal();
        ts = seg.ts;
        in_segment = 1;
        // a segment that starts without a context initialization takes stored contexts
        if (st.op == 6) begin
          gen_ctx_op(seg.sync && ts % seg.width_ctbs == 0 ? BIN_LOAD_WPP : BIN_LOAD_DEP);
        end
      end
      unique case (st.op)
        5: begin
          gen_init_ctx_at(st.a >= 128 ? st.a - 256 : st.a, st.b);
          after_init = 1;
        end
        6: begin
          if (subset_end && !after_init) gen_ctx_op(BIN_LOAD_WPP);
          gen_init_engine();
          ops[$].exp_range = st.range;
          subset_end = 0;
          pcm_end = 0;
          after_init = 0;
        end
        0: begin
          gen_regular(st.a, st.b[0], 0, st.a, st.a);
          ops[$].exp_range = st.range;
          eos_zero = 0;
        end
        1: begin
          int n;
          int v;
          n = 0;
          v = 0;
          while (i < steps.size() && steps[i].op == 1 && n < 4) begin
            v = (v << 1) | steps[i].b[0];
            n++;
            i++;
          end
          i--;
          gen_bypass_value(n, v);
          ops[$].exp_range = steps[i].range;
          eos_zero = 0;
        end
        3: begin
          bit pcm_flag;
          pcm_flag = 0;
          if (seg.pcm && !eos_zero) begin
            // pcm_flag 1 is followed by alignment and PCM samples, pcm_flag 0 by prev_intra_luma_pred_flag
            if (st.b != 0) pcm_flag = i + 2 < steps.size() && steps[i + 1].op == 'hb && steps[i + 2].op == 4;
            else pcm_flag = i + 1 < steps.size() && steps[i + 1].op == 0 && steps[i + 1].a == CTX_PREV_INTRA_LUMA;
          end
          if (eos_zero) begin
            // end_of_subset_one_bit after the last CTU of a row or tile
            gen_terminate(st.b[0]);
            subset_end = 1;
            eos_zero = 0;
          end else if (pcm_flag) begin
            gen_terminate(st.b[0]);
            if (st.b == 0) ops[$].exp_range = st.range;
            pcm_end = st.b != 0;
          end else begin
            // end_of_slice_segment_flag; the WPP store follows the second CTU of a row
            if (seg.sync && seg.width_ctbs > 1 && ts % seg.width_ctbs == 1) gen_ctx_op(BIN_SAVE_WPP);
            gen_terminate(st.b[0]);
            ops[$].ctu_end = 1;
            if (st.b != 0) begin
              gen_ctx_op(BIN_SAVE_DEP);
              if (i + 1 < steps.size() && steps[i + 1].op == 'hb) i++;
              enc.align_zero();
              gen_finish(0);
              end_nal(0, 0);
              in_segment = 0;
            end else begin
              ops[$].exp_range = st.range;
              ts++;
              eos_zero = 1;
            end
          end
        end
        4: begin
          r = new_op(BIN_RAW);
          r.count = st.a;
          r.rcount = st.a;
          r.value = st.b;
          enc.put_raw(st.b, st.a);
          r.pos = out_pos();
        end
        'hb: begin
          gen_align(0);
        end
        default: begin
          $error("%s: bins.txt operation %0h is not replayed", dir, st.op);
          errors++;
          return;
        end
      endcase
      if (st.op != 3) eos_zero = eos_zero && st.op == 'hb;
      i++;
    end
    if (in_segment) begin
      $error("%s: the last slice segment has no end_of_slice_segment_flag", dir);
      errors++;
    end
    if (seg_idx + 1 != segs.size()) begin
      $error("%s: bins of %0d slice segments, slices.txt has %0d", dir, seg_idx + 1, segs.size());
      errors++;
    end
    $display("model replay of %s: %0d steps, %0d slice segments", dir, steps.size(), segs.size());
  endfunction

  function automatic void build_scenario(string name);
    throttle = 0;
    use_gaps = 0;
    case (name)
      "basic": begin
        gen_segment(0, 1, 0, 400, 0, 0);
      end
      "mixed": begin
        throttle = 1;
        use_gaps = 1;
        for (int s = 0; s < 3; s++) gen_segment(0, 1, 0, 500, 1, 0);
      end
      "wpp": begin
        use_gaps = 1;
        gen_segment(0, 4, 0, 150, 1, 1);
        gen_segment(1, 3, 0, 150, 0, 1);
        gen_segment(1, 2, 0, 150, 1, 0);
      end
      "wpp_one_ctu": begin
        throttle = 1;
        gen_segment(0, 5, 1, 80, 0, 1);
        gen_segment(1, 4, 1, 80, 1, 0);
      end
      "init_table": begin
        for (int t = 0; t < 3; t++) begin
          for (int qp = -12; qp < 64; qp++) gen_init_ctx_at(qp, t);
        end
        gen_segment(0, 1, 0, 50, 0, 0);
      end
      "errors": begin
        use_gaps = 1;
        gen_error_cases();
        gen_segment(0, 1, 0, 100, 1, 0);
      end
      "offset_at_end": begin
        gen_offset_at_end();
        gen_segment(0, 1, 0, 50, 0, 0);
      end
      "long": begin
        throttle = 1;
        use_gaps = 1;
        for (int s = 0; s < 6; s++) gen_segment(s > 0 && $urandom_range(0, 1), $urandom_range(1, 4),
                                                 $urandom_range(0, 3) == 0, 300, 1, 1);
      end
      "reset": begin
        throttle = 1;
        use_gaps = 1;
        gen_segment(0, 2, 0, 300, 1, 0);
      end
      "model": begin
        string dir;
        throttle = 1;
        if (!$value$plusargs("model=%s", dir)) begin
          $error("test model needs +model=DIR");
          errors++;
        end else begin
          build_model(dir);
        end
      end
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase
  endfunction

endmodule
