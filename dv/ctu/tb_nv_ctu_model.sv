module tb_nv_ctu_model;
  import nv_pkg::*;
  import tb_dump_pkg::*;
  import tb_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int unsigned SEGMENT_STRIDE = 1 << 20;

  `include "ctu_dut.svh"

  // no abort, kill or residual parser answers in a clean clip
  assign abort_valid = 1'b0;
  assign abort_job   = '0;
  assign kill_valid  = 1'b0;
  assign kill_job    = '0;
  assign job_start_valid = 1'b0;
  assign job_start   = '0;
  assign resid_rsp   = '0;

  initial clk = 1'b0;
  always #1 clk = !clk;

  typedef struct {
    rec_kind_e kind;
    int        beat;
    wide_t     payload;
    string     what;
  } expect_t;

  slice_rec_t     slice_q[$];
  expect_t        exp_cu[$];
  expect_t        exp_pred[$];
  expect_t        exp_lf[$];
  expect_t        exp_tu[$];
  conceal_query_t exp_query[$];
  ctu_progress_t  exp_progress[$];
  int             segment_entries[$][$];
  int             progress_expected;
  int             progress_seen;

  // bin replay state
  int   segment;
  int   substream;
  logic serving;
  logic run_armed;
  int   runs;

  `include "tb_clip_replay.svh"
  `include "tb_verdict.svh"

  function automatic string left_text();
    return $sformatf("cu %0d, pred %0d, lf %0d, tu %0d records and %0d of %0d bin steps left", exp_cu.size(),
                     exp_pred.size(), exp_lf.size(), exp_tu.size(), steps.size() - pos, steps.size());
  endfunction

  function automatic void push(ref expect_t q[$], input rec_kind_e kind, input int beat, input wide_t payload,
                               input string what);
    expect_t e;
    e.kind    = kind;
    e.beat    = beat;
    e.payload = payload;
    e.what    = what;
    q.push_back(e);
    expected++;
  endfunction

  // escaped byte position the alignment at the end of substream k of a segment gives, and where the next starts
  function automatic int substream_start(input int seg, input int k);
    int at;
    at = SEGMENT_STRIDE * (seg + 1);
    for (int i = 0; i < k && i < segment_entries[seg].size(); i++) begin
      at += segment_entries[seg][i];
    end
    return at;
  endfunction

  // bin server: the model's next steps, answered in the request's cycle unless stalled
  always_comb begin
    bin_rsp = '0;
    serve(bin_req, win, 1'b0, rsp_value, rsp_count, rsp_used, rsp_fault);
    if (rst_n && bin_req.valid && !stall_now && !serving) begin
      bin_rsp.ack     = 1'b1;
      bin_rsp.value   = rsp_value;
      bin_rsp.count   = 5'(rsp_count);
      bin_rsp.bit_pos = BITPOS_W'(bit_pos + rsp_count);
      if (bin_req.op == BIN_INIT_ENGINE) begin
        bin_rsp.escaped_pos = OFFSET_W'(substream_start(segment, substream) + 1);
      end else if (bin_req.op == BIN_ALIGN && win[1].op != STEP_RAW) begin
        bin_rsp.escaped_pos = OFFSET_W'(substream_start(segment, substream + 1));
      end else begin
        // the model's bins tell nothing of the byte position, so every other request stays in the substream's
        // first bytes, where the check against its end never fires
        bin_rsp.escaped_pos = OFFSET_W'(substream_start(segment, substream) + 1);
      end
    end
  end

  // replay bookkeeping, and the residual parser stand-in: from a header that needs bins it takes the model's
  // residual steps in order, one a cycle, and holds busy until a CTU-level step is next. A TU hands over its
  // luma and chroma headers with no request between them, so only the first header after a request opens a run.
  always @(posedge clk) begin
    int next_pos;
    next_pos = pos;
    if (!rst_n) begin
      serving    <= 1'b0;
      resid_busy <= 1'b0;
      run_armed  <= 1'b1;
      stall_now  <= 1'b0;
    end else begin
      stall_now <= $urandom_range(99) < bin_stall;
      if (bin_req.valid && serving) begin
        fail($sformatf("bin request op %s while the residual parser is busy", bin_req.op.name()));
      end
      if (bin_rsp.ack) begin
        check_response($sformatf("%s ctx %0d count %0d qp %0d init %0d", bin_req.op.name(), bin_req.ctx,
                                 bin_req.count, $signed(bin_req.slice_qp), bin_req.init_type));
        next_pos += rsp_used;
        bit_pos   <= bit_pos + rsp_count;
        run_armed <= 1'b1;
        if (bin_req.op == BIN_ALIGN && win[1].op != STEP_RAW) begin
          substream <= substream + 1;
        end
        if (bin_req.op == BIN_FINISH) begin
          segment   <= segment + 1;
          substream <= 0;
        end
      end
      if (tu_valid && tu_ready && tu_rec.kind == K_DATA && tu_rec.beat_kind == TU_HEADER) begin
        tu_header_t h;
        h = tu_header_t'(tu_rec.payload[$bits(tu_header_t)-1:0]);
        if ((h.cmd.cbf || h.cmd.pcm) && run_armed) begin
          serving    <= 1'b1;
          resid_busy <= 1'b1;
          run_armed  <= 1'b0;
          runs++;
        end
      end
      if (serving) begin
        if (win[0].op >= 0 && win[0].resid) begin
          next_pos++;
          bit_pos <= bit_pos + 1;
        end else begin
          serving    <= 1'b0;
          resid_busy <= 1'b0;
        end
      end
      pos <= next_pos;
      win <= window_at(steps, next_pos);
    end
  end

  `include "ctu_slice_feed.svh"

  // concealment control: nothing to conceal in a clean clip
  int rsp_delay = -1;
  always @(posedge clk) begin
    conceal_rsp_valid <= 1'b0;
    conceal_rsp       <= '0;
    query_ready       <= rst_n;
    if (rst_n && query_valid && query_ready) begin
      if (exp_query.size() == 0) begin
        fail($sformatf("unexpected conceal query %p", query));
      end else begin
        conceal_query_t want;
        want = exp_query.pop_front();
        checked++;
        if (query !== want) begin
          fail($sformatf("conceal query: got %p, want %p", query, want));
        end
      end
      rsp_delay = 2;
    end else if (rsp_delay > 0) begin
      rsp_delay--;
    end else if (rsp_delay == 0) begin
      rsp_delay = -1;
      conceal_rsp_valid <= 1'b1;
    end
  end

  // output sinks
  always @(posedge clk) begin
    cu_ready   <= rst_n && $urandom_range(99) >= out_stall;
    pred_ready <= rst_n && $urandom_range(99) >= out_stall;
    lf_ready   <= rst_n && $urandom_range(99) >= out_stall;
    tu_ready   <= rst_n && $urandom_range(99) >= out_stall;
  end

  function automatic void check(ref expect_t q[$], input string stream, input rec_kind_e kind, input int beat,
                                input wide_t payload);
    expect_t want;
    if (q.size() == 0) begin
      fail($sformatf("%s: unexpected record kind %s beat %0d payload %h", stream, kind.name(), beat, payload));
      return;
    end
    want = q.pop_front();
    checked++;
    if (kind != want.kind || (kind inside {K_DATA, K_AUX} && beat != want.beat) || payload !== want.payload) begin
      fail($sformatf("%s: %s: got kind %s beat %0d payload %h, want kind %s beat %0d payload %h", stream, want.what,
                     kind.name(), beat, payload, want.kind.name(), want.beat, want.payload));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (cu_valid && cu_ready) begin
        check(exp_cu, "cu", cu_rec.kind, 0, wide_t'(cu_rec.payload));
      end
      if (pred_valid && pred_ready) begin
        check(exp_pred, "pred", pred_rec.kind, int'(pred_rec.beat_kind), wide_t'(pred_rec.payload));
      end
      if (lf_valid && lf_ready) begin
        check(exp_lf, "lf", lf_rec.kind, int'(lf_rec.beat_kind), wide_t'(lf_rec.payload));
      end
      if (tu_valid && tu_ready) begin
        check(exp_tu, "tu", tu_rec.kind, int'(tu_rec.beat_kind), wide_t'(tu_rec.payload));
      end
      if (err_valid) begin
        fail($sformatf("unexpected error event %s detail %0d ctb %0d bit %0d", err.err_class.name(), err.detail,
                       err.ctb_addr, err.bit_offset));
      end
      if (progress_valid) begin
        ctu_progress_t want;
        progress_seen++;
        if (exp_progress.size() == 0) begin
          fail($sformatf("unexpected progress pulse %p", progress));
        end else begin
          want = exp_progress.pop_front();
          // the picture-end pulse names no CTU
          if (progress.pic_end != want.pic_end || progress.job != want.job || progress.concealed != want.concealed ||
              (!want.pic_end && progress.addr_ts != want.addr_ts)) begin
            fail($sformatf("progress pulse %0d: got %p, want %p", progress_seen, progress, want));
          end
        end
      end
    end
  end

  `include "tb_clip_watchdog.svh"

  // one picture of slices.txt
  typedef struct {
    pic_param_t  pic;
    param_beat_t scaling[$];
    int          first_segment;
    int          segments;
  } picture_t;

  typedef struct {
    slice_param_t slice;
    param_beat_t  aux[$];
    param_beat_t  weights[$];
  } segment_t;

  picture_t pictures[$];
  segment_t segments[$];

  function automatic void push_all_streams(input rec_kind_e kind, input wide_t payload, input string what);
    push(exp_cu, kind, 0, payload, what);
    push(exp_pred, kind, 0, payload, what);
    push(exp_lf, kind, 0, payload, what);
    push(exp_tu, kind, 0, payload, what);
  endfunction

  function automatic void read_slices();
    rec_t recs[$];
    read_file({dump, "/slices.txt"}, recs);
    foreach (recs[i]) begin
      rec_t r;
      r = recs[i];
      if (r.kind == "pic") begin
        picture_t p;
        p.pic           = pic_of(r);
        p.first_segment = segments.size();
        p.segments      = 0;
        pictures.push_back(p);
      end else if (r.kind == "scaling") begin
        pictures[pictures.size() - 1].scaling.push_back(scaling_beat_of(r));
      end else if (r.kind == "slice") begin
        segment_t s;
        int none[$];
        s.slice = slice_of(r);
        segments.push_back(s);
        segment_entries.push_back(none);
        pictures[pictures.size() - 1].segments++;
      end else if (r.kind == "weight") begin
        segments[segments.size() - 1].weights.push_back(weight_beat_of(r));
        segments[segments.size() - 1].aux.push_back(weight_beat_of(r));
      end else if (r.kind == "entry") begin
        segments[segments.size() - 1].aux.push_back(entry_beat_of(r));
        segment_entries[segments.size() - 1].push_back(int'(r.values[1]));
      end else if (r.kind != "pic_end") begin
        fail($sformatf("slices.txt: unknown record %s", r.kind));
      end
    end
  endfunction

  function automatic void slice_push(input rec_kind_e kind, input param_beat_t beat);
    slice_rec_t r;
    r.kind = kind;
    r.beat = beat;
    slice_q.push_back(r);
  endfunction

  function automatic void build_slice_stream();
    foreach (pictures[p]) begin
      param_beat_t beats[$];
      param_beats(pictures[p].pic, PIC_PARAM_BEATS, beats);
      foreach (beats[i]) slice_push(K_PIC, beats[i]);
      foreach (pictures[p].scaling[i]) slice_push(K_AUX, pictures[p].scaling[i]);
      for (int s = pictures[p].first_segment; s < pictures[p].first_segment + pictures[p].segments; s++) begin
        conceal_query_t q;
        param_beats(segments[s].slice, SLICE_PARAM_BEATS, beats);
        foreach (beats[i]) slice_push(K_SLICE, beats[i]);
        foreach (segments[s].aux[i]) slice_push(K_AUX, segments[s].aux[i]);
        q.job       = '0;
        q.next_ts   = segments[s].slice.segment_addr_ts;
        q.size_ctbs = pictures[p].pic.size_ctbs;
        q.pic_end   = 1'b0;
        exp_query.push_back(q);
      end
      slice_push(K_PIC_END, '0);
      exp_query.push_back('{job: '0, next_ts: pictures[p].pic.size_ctbs, size_ctbs: pictures[p].pic.size_ctbs,
                            pic_end: 1'b1});
    end
  endfunction

  // the expected records of one stream file; K_PIC, K_SLICE and K_AUX beats are the ones sent, forwarded
  function automatic void read_stream(input string name, ref expect_t q[$], input bit slices, input bit weights,
                                      input bit scaling);
    rec_t recs[$];
    int   p;
    int   s;
    read_file({dump, "/", name, ".txt"}, recs);
    if (recs.size() == 0) begin
      fail($sformatf("%s.txt of %s is missing or empty", name, clip));
    end
    p = -1;
    s = 0;
    foreach (recs[i]) begin
      rec_t  r;
      string what;
      r    = recs[i];
      what = $sformatf("%s.txt line %0d", name, i + 1);
      if (r.kind == "pic") begin
        param_beat_t beats[$];
        p++;
        if (p >= pictures.size()) begin
          fail($sformatf("%s.txt has more pictures than slices.txt", name));
          return;
        end
        s = pictures[p].first_segment;
        param_beats(pictures[p].pic, PIC_PARAM_BEATS, beats);
        foreach (beats[k]) push(q, K_PIC, 0, wide_t'(beats[k]), {what, " K_PIC beat"});
        if (scaling) begin
          foreach (pictures[p].scaling[k]) push(q, K_AUX, 0, wide_t'(pictures[p].scaling[k]), {what, " scaling"});
        end
      end else if (r.kind == "ctu") begin
        ctu_info_t info;
        info = ctu_of(r);
        if (s < pictures[p].first_segment + pictures[p].segments && segments[s].slice.segment_addr_ts == info.addr_ts) begin
          if (slices) begin
            param_beat_t beats[$];
            param_beats(segments[s].slice, SLICE_PARAM_BEATS, beats);
            foreach (beats[k]) push(q, K_SLICE, 0, wide_t'(beats[k]), {what, " K_SLICE beat"});
          end
          if (weights) begin
            foreach (segments[s].weights[k]) push(q, K_AUX, 0, wide_t'(segments[s].weights[k]), {what, " weight"});
          end
          s++;
        end
        push(q, K_CTU, 0, wide_t'(info), what);
      end else if (r.kind == "ctu_end") begin
        push(q, K_CTU_END, 0, '0, what);
      end else if (r.kind == "pic_end") begin
        push(q, K_PIC_END, 0, '0, what);
      end else if (name == "cu" && r.kind == "pu") begin
        push(q, K_DATA, 0, wide_t'(cu_pu_of(r)), what);
      end else if (name == "pred" && r.kind == "cu") begin
        push(q, K_DATA, PRED_CU, wide_t'(pred_cu_of(r)), what);
      end else if (name == "pred" && r.kind == "tu") begin
        push(q, K_DATA, PRED_TU, wide_t'(pred_tu_of(r)), what);
      end else if (name == "lf" && r.kind == "sao") begin
        push(q, K_DATA, LF_SAO, wide_t'(sao_of(r)), what);
      end else if (name == "lf" && r.kind == "cu") begin
        push(q, K_DATA, LF_CU, wide_t'(lf_cu_of(r)), what);
      end else if (name == "lf" && r.kind == "tu") begin
        push(q, K_DATA, LF_TU, wide_t'(lf_tu_of(r)), what);
      end else if (name == "tu" && r.kind == "tu") begin
        push(q, K_DATA, TU_HEADER, wide_t'(tu_cmd_only(tu_header_of(r))), what);
      end else if (name == "tu" && (r.kind == "coeff" || r.kind == "pcm")) begin
        // written by nv_resid
        continue;
      end else begin
        fail($sformatf("%s: unknown record %s", what, r.kind));
      end
      if (name == "cu" && (r.kind == "ctu" || r.kind == "pic_end")) begin
        ctu_progress_t pulse;
        pulse         = '0;
        pulse.pic_end = r.kind == "pic_end";
        if (r.kind == "ctu") begin
          pulse.addr_ts   = ctu_of(r).addr_ts;
          pulse.concealed = ctu_of(r).concealed;
        end
        exp_progress.push_back(pulse);
        progress_expected++;
      end
    end
  endfunction

  task automatic run_to_end();
    int idle;
    idle = 0;
    while (idle < 400) begin
      @(posedge clk);
      if (slice_q.size() == 0 && exp_cu.size() == 0 && exp_pred.size() == 0 && exp_lf.size() == 0 &&
          exp_tu.size() == 0 && !serving) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  initial begin
    errors            = 0;
    checked           = 0;
    expected          = 0;
    progress_expected = 0;
    progress_seen     = 0;
    cycle             = 0;
    pos               = 0;
    segment           = 0;
    substream         = 0;
    bit_pos           = 0;
    runs              = 0;
    out_stall         = 10;
    bin_stall         = 10;
    rst_n             = 1'b0;
    if (start_clip()) begin
      read_slices();
      build_slice_stream();
      read_stream("cu", exp_cu, 1, 1, 0);
      read_stream("pred", exp_pred, 0, 0, 0);
      read_stream("lf", exp_lf, 1, 0, 0);
      read_stream("tu", exp_tu, 0, 0, 1);
      read_bins({dump, "/bins.txt"}, steps);
      win = window_at(steps, 0);
      if (steps.size() == 0) begin
        fail($sformatf("bins.txt of %s is missing or empty", clip));
      end
    end
    $display("%s: %0d pictures, %0d segments, %0d bin steps, %0d records expected", clip, pictures.size(),
             segments.size(), steps.size(), expected);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    if (errors == 0 && dump_faults == 0) begin
      run_to_end();
    end

    if (exp_cu.size() + exp_pred.size() + exp_lf.size() + exp_tu.size() != 0) begin
      fail($sformatf("records never came: cu %0d, pred %0d, lf %0d, tu %0d", exp_cu.size(), exp_pred.size(),
                     exp_lf.size(), exp_tu.size()));
    end
    if (exp_query.size() != 0) begin
      fail($sformatf("%0d conceal queries never came", exp_query.size()));
    end
    if (progress_seen != progress_expected) begin
      fail($sformatf("%0d progress pulses, %0d expected", progress_seen, progress_expected));
    end
    check_steps_used("bin steps");
    $display("checked %0d records, %0d bin steps, %0d residual runs, %0d cycles", checked, pos, runs, cycle);
    finish_verdict(checked == expected + segments.size() + pictures.size());
  end

endmodule
