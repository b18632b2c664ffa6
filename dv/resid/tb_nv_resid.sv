module tb_nv_resid;
  import nv_pkg::*;
  import cabac_enc_pkg::*;
  import resid_enc_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;

  logic clk;
  logic rst_n;

  ring_port_t dring;
  ring_ctl_t  dring_ctl;
  bin_req_t   ctu_req;
  bin_rsp_t   ctu_rsp;
  bin_req_t   resid_req;
  bin_rsp_t   resid_rsp;
  logic       cabac_busy;
  logic [2:0] cabac_bins;

  `include "resid_dut.svh"

  nv_cabac u_cabac (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_dring(dring),
    .o_dring_ctl(dring_ctl),
    .i_ctu_bin_req(ctu_req),
    .o_ctu_bin_rsp(ctu_rsp),
    .i_resid_bin_req(resid_req),
    .o_resid_bin_rsp(resid_rsp),
    .i_held(resid_held),
    .o_busy(cabac_busy),
    .o_bins(cabac_bins)
  );

  // nv_ctu hands a block's first request over in the cycle of the bin that ends its own syntax
  logic first_armed;

  assign first_valid = first_armed && ctu_rsp.ack;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // the nv_ctu side: bin requests, records and waits, in order
  typedef enum { A_BIN, A_REC, A_WAIT_IDLE } action_kind_e;

  class action;
    action_kind_e kind;
    bin_req_t     req;
    int           value;
    bit           check;
    tu_rec_t      rec;
    bit           first;
    bin_req_t     first_req;
  endclass

  action          actions [$];
  tu_rec_t        expected [$];
  byte unsigned   nal [$];
  int             nal_start_bit;
  cabac_encoder   enc;
  resid_encoder   renc;
  string          test_name;
  int             errors;
  int             expected_errors;
  int             served_bins;
  int             range_pos = -1;
  int             prefix_pos = -1;
  int             seen_errors;
  int             backpressure;
  int             cycle;
  int             resid_bins;
  int             resid_cycles;
  int             block_cycles = 0;
  int             block_bins = 0;
  int             worst_block_cycles = 0;
  int             worst_block_bins = 0;
  pic_param_t     pic;
  bit             ts_enabled;
  bit             sdh_enabled;
  int             pcm_luma;
  int             pcm_chroma;
  int             big_levels;
  int             checked;
  int             parse_cycles;
  int             parse_bins;
  bit             prefix_error_seen;
  bit             stop_at_error;
  // the job is killed and its NAL unit cut inside a PCM block, as the fetch of a killed job stops
  bit             cut_by_kill;
  int             cut_byte;
  bit             cut_seen;
  int             checked_groups;

  // hand-off: idle cycles from the bin that pushes a header to the first request of its block
  int handoff_blocks = 0;
  int handoff_idle = 0;
  int handoff_worst = 0;
  int handoff_run = 0;
  bit handoff_open = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      handoff_open = 0;
    end else if (handoff_open) begin
      if (resid_req.valid) begin
        handoff_open = 0;
        handoff_blocks++;
        handoff_idle += handoff_run;
        if (handoff_run > handoff_worst) handoff_worst = handoff_run;
      end else begin
        handoff_run++;
      end
    end else if (first_valid) begin
      handoff_open = 1;
      handoff_run = 0;
    end
  end

  function automatic void add_bin(bin_op_e op, int ctx, int count, int value, bit check); /*verilator no_inline_task*/
    action a;
    a = new();
    a.kind = A_BIN;
    a.req = '0;
    a.req.valid = 1'b1;
    a.req.op = op;
    a.req.ctx = CTX_IDX_W'(ctx);
    a.req.count = 5'(count);
    a.value = value;
    a.check = check;
    actions.push_back(a);
  endfunction

  function automatic void add_rec(tu_rec_t r, bit expect_same); /*verilator no_inline_task*/
    action a;
    a = new();
    a.kind = A_REC;
    a.rec = r;
    actions.push_back(a);
    if (expect_same) expected.push_back(r);
  endfunction

  function automatic void add_wait(); /*verilator no_inline_task*/
    action a;
    a = new();
    a.kind = A_WAIT_IDLE;
    actions.push_back(a);
  endfunction

  function automatic tu_rec_t header_rec(tu_cmd_t c, bit ts, int groups); /*verilator no_inline_task*/
    tu_rec_t r;
    tu_header_t h;
    h = '0;
    h.cmd = c;
    h.transform_skip = ts;
    h.num_groups = 5'(groups > 31 ? 31 : groups);
    r = '0;
    r.kind = K_DATA;
    r.beat_kind = TU_HEADER;
    r.payload = TU_PAYLOAD_W'(h);
    return r;
  endfunction

  // other syntax of nv_ctu: regular bins outside the residual contexts
  function automatic void ctu_bins(int n); /*verilator no_inline_task*/
    for (int i = 0; i < n; i++) begin
      int ctx;
      bit b;
      ctx = $urandom_range(0, 39);
      b = $urandom_range(0, 1);
      enc.encode_decision(ctx, b);
      add_bin(BIN_REGULAR, ctx, 1, b, 1);
    end
  endfunction

  // a random block; sign data hiding fixes the hidden sign to the level parity
  function automatic tu_block make_block(int log2, int cidx, int scan, bit tqb); /*verilator no_inline_task*/
    tu_block t;
    int size, density, mode;
    t = new();
    t.log2 = log2;
    t.cidx = cidx;
    t.scan = scan;
    t.tqb = tqb;
    t.sdh = sdh_enabled;
    t.ts_allowed = ts_enabled && !tqb && log2 == 2;
    t.ts = t.ts_allowed ? $urandom_range(0, 1) : 0;
    size = 1 << log2;
    density = $urandom_range(1, 100);
    mode = $urandom_range(0, 9);
    for (int y = 0; y < 32; y++) for (int x = 0; x < 32; x++) t.coeff[y][x] = 0;
    for (int y = 0; y < size; y++) begin
      for (int x = 0; x < size; x++) begin
        if ($urandom_range(1, 100) <= density / (1 + (x + y) / 4)) begin
          int mag;
          if (big_levels == 2 && $urandom_range(0, 1)) mag = $urandom_range(40, 3000);
          else case ($urandom_range(0, 19))
            0, 1, 2, 3, 4, 5, 6, 7, 8, 9: mag = 1;
            10, 11, 12, 13: mag = 2;
            14, 15: mag = $urandom_range(3, 6);
            16, 17: mag = $urandom_range(7, 60);
            18: mag = $urandom_range(61, 3000);
            default: mag = big_levels != 0 ? $urandom_range(3001, 32767) : $urandom_range(3, 20);
          endcase
          t.coeff[y][x] = $urandom_range(0, 1) ? -mag : mag;
        end
      end
    end
    // a single coefficient, at a random place, now and then
    if (mode == 0) begin
      for (int y = 0; y < size; y++) for (int x = 0; x < size; x++) t.coeff[y][x] = 0;
      t.coeff[$urandom_range(0, size - 1)][$urandom_range(0, size - 1)] = $urandom_range(0, 1) ? 1 : -3;
    end
    if (mode == 1 && big_levels != 0) t.coeff[0][0] = $urandom_range(0, 1) ? 32767 : -32768;
    if (mode == 2) begin
      for (int y = 0; y < size; y++) for (int x = 0; x < size; x++) t.coeff[y][x] = (x + y) % 3 - 1;
    end
    // at least one coefficient
    begin
      bit any;
      any = 0;
      for (int y = 0; y < size; y++) for (int x = 0; x < size; x++) any |= t.coeff[y][x] != 0;
      if (!any) t.coeff[0][0] = 5;
    end
    if (t.sdh && !tqb) begin
      int sbs;
      sbs = size / 4;
      for (int i = 0; i < sbs * sbs; i++) begin
        int xs, ys, first, last, parity;
        scan_pos(sbs, scan, i, xs, ys);
        first = 16;
        last = -1;
        parity = 0;
        for (int n = 15; n >= 0; n--) begin
          int xp, yp, v;
          scan_pos(4, scan, n, xp, yp);
          v = t.coeff[ys * 4 + yp][xs * 4 + xp];
          if (v != 0) begin
            if (last < 0) last = n;
            first = n;
            parity ^= (v < 0 ? -v : v) & 1;
          end
        end
        if (last - first > 3) begin
          int xp, yp, v;
          scan_pos(4, scan, first, xp, yp);
          v = t.coeff[ys * 4 + yp][xs * 4 + xp];
          v = v < 0 ? -v : v;
          // +32768 is out of range: one less flips the parity, so the hidden sign turns negative
          if (!parity && v == 32768) begin
            v = 32767;
            parity = 1;
          end
          t.coeff[ys * 4 + yp][xs * 4 + xp] = parity ? -v : v;
        end
      end
    end
    return t;
  endfunction

  // coefficient groups as nv_resid must emit them
  function automatic int expect_groups(tu_block t); /*verilator no_inline_task*/
    int size, sbs, count;
    bit range_error;
    tu_rec_t beats [$];
    size = 1 << t.log2;
    sbs = size / 4;
    count = 0;
    range_error = 0;
    for (int i = sbs * sbs - 1; i >= 0; i--) begin
      int xs, ys;
      bit any;
      tu_coeff_t c;
      scan_pos(sbs, t.scan, i, xs, ys);
      any = 0;
      c = '0;
      c.group_x = 3'(xs);
      c.group_y = 3'(ys);
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          int v;
          v = t.coeff[ys * 4 + y][xs * 4 + x];
          if (v > 32767 || v < -32768) range_error = 1;
          c.coeff[4 * y + x] = COEFF_W'(v > 32767 ? 32767 : (v < -32768 ? -32768 : v));
          any |= v != 0;
        end
      end
      if (any) begin
        tu_rec_t r;
        r = '0;
        r.kind = K_DATA;
        r.beat_kind = TU_COEFF;
        r.payload = TU_PAYLOAD_W'(c);
        beats.push_back(r);
        count++;
      end
    end
    if (beats.size() > 0) begin
      tu_coeff_t c;
      c = tu_coeff_t'(beats[$].payload);
      c.last = 1'b1;
      beats[$].payload = TU_PAYLOAD_W'(c);
    end
    foreach (beats[i]) expected.push_back(beats[i]);
    if (range_error) expected_errors++;
    return count;
  endfunction

  function automatic int scan_of(int log2, int comp, bit intra, int mode); /*verilator no_inline_task*/
    if (intra && (log2 == 2 || (log2 == 3 && comp == 0))) begin
      if (mode >= 6 && mode <= 14) return 2;
      if (mode >= 22 && mode <= 30) return 1;
    end
    return 0;
  endfunction

  int forced_level;

  function automatic void gen_tu(int log2, int comp); /*verilator no_inline_task*/
    tu_cmd_t c;
    tu_block t;
    int groups;
    c = '0;
    c.comp = comp_e'(comp);
    c.x = 6'($urandom_range(0, 63));
    c.y = 6'($urandom_range(0, 63));
    c.log2_size = 3'(log2);
    c.cbf = 1'b1;
    c.intra = $urandom_range(0, 1);
    c.intra_mode = 6'($urandom_range(0, 34));
    c.qp = 7'($urandom_range(0, 51));
    c.transquant_bypass = $urandom_range(0, 7) == 0;
    t = make_block(log2, comp > 0, scan_of(log2, comp, c.intra, c.intra_mode), c.transquant_bypass);
    if (forced_level != 0) begin
      // the level sits alone at the last scan position, so no sign is hidden and it is coded first
      for (int y = 0; y < 32; y++) for (int x = 0; x < 32; x++) t.coeff[y][x] = 0;
      t.coeff[(1 << log2) - 1][(1 << log2) - 1] = forced_level;
      // two more levels of the same group come after it, the second making the sum even for a hidden sign
      if (forced_tail) begin
        int magnitude;
        magnitude = forced_level < 0 ? -forced_level : forced_level;
        t.coeff[(1 << log2) - 1][(1 << log2) - 2] = 40;
        t.coeff[(1 << log2) - 2][(1 << log2) - 1] = 40 + ((magnitude + 40) & 1);
      end
      forced_level = 0;
    end
    renc.encode(t);
    groups = 0;
    // the header goes out first, so count the groups into a scratch queue
    begin
      int mark;
      tu_rec_t hdr;
      mark = expected.size();
      hdr = '0;
      expected.push_back(hdr);
      groups = expect_groups(t);
      expected[mark] = header_rec(c, t.ts, groups);
    end
    add_rec(header_rec(c, 0, 0), 0);
    // the first bin of the block, from the encoder's own rule
    actions[$].first = 1;
    actions[$].first_req = '0;
    actions[$].first_req.valid = 1'b1;
    actions[$].first_req.op = BIN_REGULAR;
    actions[$].first_req.count = 5'd1;
    actions[$].first_req.ctx = CTX_IDX_W'(t.ts_allowed ? CTX_TS + (comp > 0) : CTX_LX + renc.last_ctx(t, 0));
    add_wait();
  endfunction

  function automatic void gen_pcm(int log2); /*verilator no_inline_task*/
    int depth;
    add_bin(BIN_TERMINATE, 0, 1, 1, 1);
    enc.encode_terminate(1);
    enc.align_zero();
    add_bin(BIN_ALIGN, 0, 1, 0, 0);
    for (int comp = 0; comp < 3; comp++) begin
      tu_cmd_t c;
      int l, n;
      tu_pcm_t beat;
      c = '0;
      c.comp = comp_e'(comp);
      l = comp == 0 ? log2 : log2 - 1;
      c.log2_size = 3'(l);
      c.pcm = 1'b1;
      c.intra = 1'b1;
      add_rec(header_rec(c, 0, 0), 1);
      depth = comp == 0 ? pcm_luma : pcm_chroma;
      n = 1 << (2 * l);
      beat = '0;
      for (int s = 0; s < n; s++) begin
        int v;
        v = $urandom_range(0, (1 << depth) - 1);
        enc.put_raw(v, depth);
        beat.sample[s % 8] = SAMPLE_W'(v);
        if (s % 8 == 7 || s == n - 1) begin
          tu_rec_t r;
          beat.last = s == n - 1;
          r = '0;
          r.kind = K_DATA;
          r.beat_kind = TU_PCM;
          r.payload = TU_PAYLOAD_W'(beat);
          expected.push_back(r);
          beat = '0;
        end
      end
    end
    add_wait();
    enc.start();
    add_bin(BIN_INIT_ENGINE, 0, 1, 0, 0);
  endfunction

  function automatic tu_rec_t simple_rec(rec_kind_e kind, logic [TU_PAYLOAD_W-1:0] payload); /*verilator no_inline_task*/
    tu_rec_t r;
    r = '0;
    r.kind = kind;
    r.payload = payload;
    return r;
  endfunction

  int force_index;
  int force_value;
  bit forced_tail;

  function automatic void gen_slice(int tus, bit pcm, bit finish = 1); /*verilator no_inline_task*/
    ctu_info_t ctu;
    int qp, itype;
    qp = $urandom_range(0, 51);
    itype = $urandom_range(0, 2);
    enc.init_contexts(qp, itype);
    begin
      action a;
      add_bin(BIN_INIT_CTX, 0, 1, 0, 0);
      actions[$].req.slice_qp = QP_W'(qp);
      actions[$].req.init_type = 2'(itype);
    end
    enc.start();
    add_bin(BIN_INIT_ENGINE, 0, 1, 0, 0);
    for (int b = 0; b < PIC_PARAM_BEATS; b++) begin
      param_beat_t beat;
      beat = '0;
      beat.index = PARAM_IDX_W'(b);
      beat.word = PARAM_W'(pic >> (PARAM_W * b));
      add_rec(simple_rec(K_PIC, TU_PAYLOAD_W'(beat)), 1);
    end
    for (int b = 0; b < 3; b++) begin
      param_beat_t beat;
      beat = '0;
      beat.aux = AUX_SCALING;
      beat.index = PARAM_IDX_W'(b);
      beat.word = {$urandom(), $urandom()};
      add_rec(simple_rec(K_AUX, TU_PAYLOAD_W'(beat)), 1);
    end
    ctu = '0;
    ctu.job = 4'd3;
    ctu.addr_rs = 16'd77;
    ctu.slice_addr_rs = 16'd70;
    add_rec(simple_rec(K_CTU, TU_PAYLOAD_W'(ctu)), 1);
    for (int i = 0; i < tus; i++) begin
      int pick;
      ctu_bins($urandom_range(0, 6));
      pick = $urandom_range(0, 99);
      if (i == force_index) begin
        forced_level = force_value;
        pick = 50;
      end
      if (pick < 8) begin
        tu_cmd_t c;
        c = '0;
        c.log2_size = 3'($urandom_range(2, 5));
        c.comp = comp_e'($urandom_range(0, 2));
        add_rec(header_rec(c, 0, 0), 1);
      end else if (pick < 11 && pcm) begin
        gen_pcm($urandom_range(3, 5));
      end else begin
        int log2, comp;
        comp = $urandom_range(0, 2);
        log2 = comp == 0 ? $urandom_range(2, 5) : $urandom_range(2, 4);
        gen_tu(log2, comp);
        // a transform unit hands over its chroma blocks back to back
        if (comp == 0 && $urandom_range(0, 2) == 0) begin
          gen_tu(log2 > 2 ? log2 - 1 : 2, 1);
          gen_tu(log2 > 2 ? log2 - 1 : 2, 2);
        end
      end
    end
    if (finish) begin
      add_rec(simple_rec($urandom_range(0, 3) == 0 ? K_ABORT : K_CTU_END, '0), 1);
      add_rec(simple_rec(K_PIC_END, '0), 1);
      add_bin(BIN_TERMINATE, 0, 1, 1, 1);
      enc.encode_terminate(1);
      enc.align_zero();
      add_bin(BIN_FINISH, 0, 1, 0, 0);
    end
  endfunction

  function automatic void build_nal(); /*verilator no_inline_task*/
    nal.delete();
    for (int i = 0; i < 3; i++) nal.push_back(8'($urandom_range(0, 255)));
    nal_start_bit = 24;
    for (int i = 0; i < enc.out.size(); i += 8) begin
      byte unsigned b;
      b = 0;
      for (int k = 0; k < 8; k++) b = (b << 1) | enc.out[i + k];
      nal.push_back(b);
    end
  endfunction

  // ring of one NAL unit
  int ring_ptr;
  bit ring_done;

  always_comb begin
    dring = '0;
    if (!ring_done && nal.size() > 0) begin
      int size_bits;
      size_bits = 8 * nal.size();
      dring.valid = 1'b1;
      dring.nal_end = 1'b1;
      dring.avail = 6'(size_bits - ring_ptr > 32 ? 32 : size_bits - ring_ptr);
      for (int k = 0; k < 32; k++) begin
        int p;
        p = ring_ptr + k;
        if (p < size_bits) dring.window[31-k] = nal[p/8][7 - p%8];
      end
      dring.bit_pos = 32'(ring_ptr);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_ptr <= nal_start_bit;
      ring_done <= 1'b0;
    end else begin
      ring_ptr <= ring_ptr + dring_ctl.advance;
      if (dring_ctl.done) ring_done <= 1'b1;
    end
  end

  // output check with backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      tu_ready <= 1'b1;
      if (ctu_rsp.ack || resid_rsp.ack || cmd_ready || tu_valid || resid_busy || err_valid) begin
        $error("a port moved during reset");
        errors++;
      end
    end else begin
      cycle <= cycle + 1;
      if (cabac_busy) resid_cycles <= resid_cycles + 1;
      if (resid_busy) begin
        parse_cycles++;
        block_cycles++;
        if (resid_rsp.ack) begin
          parse_bins += (resid_req.op == BIN_RAW) ? 0 : int'(resid_rsp.count);
          block_bins += (resid_req.op == BIN_RAW) ? 0 : int'(resid_rsp.count);
        end
      end else if (block_cycles != 0) begin
        if (block_cycles > worst_block_cycles) begin
          worst_block_cycles = block_cycles;
          worst_block_bins = block_bins;
        end
        block_cycles = 0;
        block_bins = 0;
      end
      resid_bins <= resid_bins + int'(cabac_bins);
      // the RBSP position after the bin that ends the first out-of-range level
      if (resid_rsp.ack && resid_req.op != BIN_RAW) begin
        served_bins += int'(resid_rsp.count);
        if (served_bins == renc.range_bin) range_pos = int'(resid_rsp.bit_pos);
        // a bypass bin is one bit, so the 18th one of a prefix lies as many bits before the response's end as
        // bins of the response follow it
        if (renc.prefix_bin > 0 && served_bins >= renc.prefix_bin && served_bins - int'(resid_rsp.count) < renc.prefix_bin)
          prefix_pos = int'(resid_rsp.bit_pos) - (served_bins - renc.prefix_bin);
      end
      if (resid_rsp.ack && resid_rsp.error) cut_seen = 1;
      if (tu_valid && tu_ready && (prefix_error_seen || cut_seen)) begin
        // the parse no longer follows the stream after a prefix overrun or past the cut
      end else if (tu_valid && tu_ready) begin
        if (expected.size() == 0) begin
          $error("unexpected record kind %0d beat %0d", tu.kind, tu.beat_kind);
          errors++;
        end else begin
          tu_rec_t e;
          e = expected.pop_front();
          checked++;
          if (tu.beat_kind == TU_COEFF && tu.kind == K_DATA) checked_groups++;
          if (tu != e) begin
            $error("record mismatch: kind %0d beat %0d, expected kind %0d beat %0d", tu.kind, tu.beat_kind,
                   e.kind, e.beat_kind);
            if (tu.beat_kind == TU_COEFF && e.beat_kind == TU_COEFF) begin
              tu_coeff_t a, b;
              a = tu_coeff_t'(tu.payload);
              b = tu_coeff_t'(e.payload);
              $display("  group (%0d,%0d) last %0b, expected (%0d,%0d) last %0b", a.group_x, a.group_y, a.last,
                       b.group_x, b.group_y, b.last);
              for (int k = 0; k < 16; k++) begin
                if (a.coeff[k] != b.coeff[k]) $display("  coeff %0d: %0d, expected %0d", k, a.coeff[k], b.coeff[k]);
              end
            end
            if (tu.beat_kind == TU_HEADER && e.beat_kind == TU_HEADER) begin
              tu_header_t a, b;
              a = tu_header_t'(tu.payload[$bits(tu_header_t)-1:0]);
              b = tu_header_t'(e.payload[$bits(tu_header_t)-1:0]);
              $display("  header ts %0b groups %0d, expected ts %0b groups %0d", a.transform_skip, a.num_groups,
                       b.transform_skip, b.num_groups);
            end
            errors++;
          end
        end
      end
      tu_ready <= $urandom_range(0, 99) >= backpressure;
      if (err_valid) begin
        seen_errors++;
        $display("error event: class %0d detail %0d job %0d ctb %0d slice %0d bit %0d", err.err_class, err.detail,
                 err.job, err.ctb_addr, err.slice_addr, err.bit_offset);
        if (err.detail == 8'd2) prefix_error_seen = 1;
        if (err.detail == 8'd2 && renc.prefix_bin > 0 && int'(err.bit_offset) != prefix_pos) begin
          $error("prefix error at bit %0d, the 18th one of the prefix ends at bit %0d", err.bit_offset, prefix_pos);
          errors++;
        end
        if (err.detail == 8'd3 && int'(err.bit_offset) != range_pos) begin
          $error("range error at bit %0d, the level ends at bit %0d", err.bit_offset, range_pos);
          errors++;
        end
        if (err.err_class != ERR_SYNTAX_RANGE || err.job != 4'd3 || err.ctb_addr != 16'd77 ||
            err.slice_addr != 16'd70 || (err.detail != 8'd2 && err.detail != 8'd3)) begin
          $error("error event fields wrong");
          errors++;
        end
      end
      if (resid_busy && ctu_req.valid) begin
        $error("nv_ctu side requested a bin while nv_resid was busy");
        errors++;
      end
    end
  end

  // the nv_ctu side
  task automatic run_actions(); /*verilator no_inline_task*/
    int idx;
    idx = 0;
    while (idx < actions.size()) begin
      action a;
      a = actions[idx];
      unique case (a.kind)
        A_BIN: begin
          ctu_req <= a.req;
          if (idx + 1 < actions.size() && actions[idx + 1].kind == A_REC && actions[idx + 1].first) begin
            first_armed <= 1'b1;
            first_req <= actions[idx + 1].first_req;
          end
          do @(posedge clk); while (!ctu_rsp.ack);
          first_armed <= 1'b0;
          if (a.check && int'(ctu_rsp.value[0]) != a.value) begin
            $error("nv_ctu bin %0d (%s ctx %0d): %0d, expected %0d", idx, a.req.op.name(), a.req.ctx,
                   ctu_rsp.value[0], a.value);
            errors++;
          end
          if (ctu_rsp.error) begin
            $error("nv_ctu request %0d (%s) flagged an error", idx, a.req.op.name());
            errors++;
          end
          ctu_req <= '0;
        end
        A_REC: begin
          cmd_valid <= 1'b1;
          cmd <= a.rec;
          do @(posedge clk); while (!cmd_ready);
          cmd_valid <= 1'b0;
        end
        default: begin
          // the cycle after the header is taken carries no request, then busy rules
          @(posedge clk);
          while (resid_busy) @(posedge clk);
        end
      endcase
      idx++;
    end
  endtask

  initial begin
    errors = 0;
    seen_errors = 0;
    expected_errors = 0;
    served_bins = 0;
    cycle = 0;
    checked = 0;
    checked_groups = 0;
    resid_bins = 0;
    resid_cycles = 0;
    backpressure = 0;
    big_levels = 0;
    cmd_valid = 1'b0;
    cmd = '0;
    ctu_req = '0;
    first_armed = 1'b0;
    first_req = '0;
    enc = new();
    renc = new(enc);
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    prefix_error_seen = 0;

    build_scenario(test_name);

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // reset in mid-traffic: the nv_ctu side restarts with a new slice while reset is still low
    if (test_name == "reset") begin
      fork
        run_actions();
        wait (checked >= 150);
      join_any
      disable fork;
      @(negedge clk);
      rst_n = 1'b0;
      ctu_req = '0;
      first_armed = 1'b0;
      cmd_valid = 1'b0;
      actions.delete();
      expected.delete();
      enc = new();
      renc = new(enc);
      expected_errors = 0;
      seen_errors = 0;
      served_bins = 0;
      build_scenario("mixed");
      @(negedge clk);
      nal_start_bit = 24;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
    end

    fork
      begin
        run_actions();
        if (stop_at_error || cut_by_kill) repeat (200) @(posedge clk);
        else wait (expected.size() == 0);
        repeat (10) @(posedge clk);
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $error("watchdog: %0d records still expected", expected.size());
        errors++;
      end
    join_any
    disable fork;

    if (!ring_done && !stop_at_error && !cut_by_kill) begin
      $error("the NAL unit was not finished");
      errors++;
    end
    if (stop_at_error && !prefix_error_seen) begin
      $error("no error event for the prefix overrun");
      errors++;
    end
    if (cut_by_kill && !cut_seen) begin
      $error("the PCM block never reached the end of the cut NAL unit");
      errors++;
    end
    if (!stop_at_error && seen_errors != expected_errors) begin
      $error("%0d error events, expected %0d", seen_errors, expected_errors);
      errors++;
    end
    $display("hand-off: %0d blocks requested after a bin of nv_ctu, %0d idle cycles, worst %0d", handoff_blocks,
             handoff_idle, handoff_worst);
    if ($test$plusargs("handoff") && (handoff_blocks == 0 || handoff_idle != 0)) begin
      $error("the hand-off is not bubble-free: %0d blocks, %0d idle cycles", handoff_blocks, handoff_idle);
      errors++;
    end
    $display("%0d records checked, %0d of them coefficient groups", checked, checked_groups);
    $display("nv_resid decoded %0d bins in %0d busy cycles", parse_bins, parse_cycles);
    $display("worst CTU %0d busy cycles for %0d bins (the test sends one CTU), worst block %0d cycles for %0d bins",
             parse_cycles, parse_bins, worst_block_cycles, worst_block_bins);
    $display("%0d cycles, %0d bins while the engine was live over %0d cycles", cycle, resid_bins, resid_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  function automatic void build_scenario(string name); /*verilator no_inline_task*/
    ts_enabled = 1;
    sdh_enabled = 1;
    pcm_luma = 8;
    pcm_chroma = 7;
    big_levels = 0;
    backpressure = 0;
    forced_level = 0;
    force_index = -1;
    force_value = 0;
    forced_tail = 0;
    stop_at_error = 0;
    cut_by_kill = 0;
    cut_byte = -1;
    cut_seen = 0;
    case (name)
      "basic": begin
        sdh_enabled = 0;
        gen_slice_setup();
        gen_slice(40, 0);
      end
      "sdh": begin
        gen_slice_setup();
        gen_slice(60, 0);
      end
      "mixed": begin
        backpressure = 40;
        gen_slice_setup();
        gen_slice(150, 1);
      end
      "big_levels": begin
        big_levels = 1;
        backpressure = 20;
        gen_slice_setup();
        gen_slice(60, 1);
      end
      "high_levels": begin
        big_levels = 2;
        gen_slice_setup();
        gen_slice(60, 0);
      end
      "pcm": begin
        backpressure = 60;
        pcm_luma = 10;
        pcm_chroma = 5;
        gen_slice_setup();
        gen_slice(40, 1);
      end
      "range_error": begin
        gen_slice_setup();
        force_index = 10;
        force_value = 32769;
        gen_slice(20, 0);
      end
      "range_error_tail": begin
        gen_slice_setup();
        force_index = 10;
        force_value = 32768;
        forced_tail = 1;
        gen_slice(20, 0);
      end
      "range_error_negative": begin
        gen_slice_setup();
        force_index = 5;
        force_value = -32770;
        gen_slice(20, 0);
      end
      "prefix_error": begin
        stop_at_error = 1;
        gen_slice_setup();
        gen_slice(10, 0, 0);
        forced_level = 4000000;
        gen_tu(2, 0);
      end
      // a level of 40,000 alone has a remaining-level prefix of exactly 18 ones, the last two of them in a
      // request that ends with the prefix's 0
      "prefix_error_18": begin
        stop_at_error = 1;
        gen_slice_setup();
        gen_slice(10, 0, 0);
        forced_level = 40000;
        gen_tu(2, 0);
      end
      // the NAL unit of a killed job ends inside the luma samples of a PCM unit: the block reads to its end, and
      // the truncation is not recorded because the job was killed
      "killed": begin
        int samples_from;
        cut_by_kill = 1;
        killed = 1'b1;
        backpressure = 20;
        gen_slice_setup();
        gen_slice(12, 1, 0);
        samples_from = enc.out.size();
        gen_pcm(4);
        cut_byte = 3 + (samples_from + (enc.out.size() - samples_from) / 2) / 8;
        // the engine restart after the samples lies past the cut
        void'(actions.pop_back());
      end
      "reset": begin
        backpressure = 30;
        gen_slice_setup();
        gen_slice(80, 1);
      end
      default: begin
        $error("unknown test %s", name);
        errors++;
      end
    endcase
    build_nal();
    if (cut_byte >= 0) begin
      while (nal.size() > cut_byte) void'(nal.pop_back());
    end
  endfunction

  function automatic void gen_slice_setup(); /*verilator no_inline_task*/
    pic = '0;
    pic.transform_skip_enabled = ts_enabled;
    pic.sign_data_hiding = sdh_enabled;
    pic.pcm_enabled = 1'b1;
    pic.pcm_bit_depth_luma = 4'(pcm_luma);
    pic.pcm_bit_depth_chroma = 4'(pcm_chroma);
    pic.width = 13'd1920;
    pic.height = 12'd1080;
  endfunction

endmodule
