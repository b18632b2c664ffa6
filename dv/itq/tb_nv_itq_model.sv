module tb_nv_itq_model;
  import nv_pkg::*;
  import tb_dump_pkg::*;
  import tb_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20_000_000;
  logic       clk;
  logic       rst_n;
  logic       tu_valid;
  logic       tu_ready;
  tu_rec_t    tu;
  logic       resid_valid;
  logic       resid_ready;
  resid_rec_t resid;
  logic       err_valid;
  err_event_t err;

  nv_itq #(
    .NUM_STREAMS(16),
    .MAX_PIC_WIDTH(4096),
    .MAX_PIC_HEIGHT(2176),
    .MAX_BIT_DEPTH(10)
  ) dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_tu_valid(tu_valid),
    .o_tu_ready(tu_ready),
    .i_tu(tu),
    .o_resid_valid(resid_valid),
    .i_resid_ready(resid_ready),
    .o_resid(resid),
    .o_err_valid(err_valid),
    .o_err(err)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  tu_rec_t    stim_q[$];
  resid_rec_t expect_q[$];
  int         errors;
  int         checked;
  int         expected;
  longint     cycle;
  int         in_gap;
  int         out_stall;
  string      clip;
  string      dump;
  string      model_clip;
  int         reset_at;

  rec_t slice_recs[$];
  rec_t tu_recs[$];
  rec_t resid_recs[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d records still expected", expect_q.size());
      $display("TEST FAILED");
      $finish;
    end
  end

  // driver with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      tu_valid <= 1'b0;
    end else if (!tu_valid || tu_ready) begin
      if (stim_q.size() > 0 && $urandom_range(99) >= in_gap) begin
        tu       <= stim_q.pop_front();
        tu_valid <= 1'b1;
      end else begin
        tu_valid <= 1'b0;
      end
    end
  end

  // monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      resid_ready <= 1'b0;
    end else begin
      resid_ready <= $urandom_range(99) >= out_stall;
      if (resid_valid && resid_ready) begin
        if (expect_q.size() == 0) begin
          $error("unexpected record kind %0d", resid.kind);
          errors++;
        end else begin
          resid_rec_t want;
          want = expect_q.pop_front();
          checked++;
          if (resid !== want) begin
            errors++;
            if (errors <= 20) begin
              $error("record %0d: got kind %0d beat %0d payload %h, want kind %0d beat %0d payload %h", checked,
                     resid.kind, resid.beat_kind, resid.payload, want.kind, want.beat_kind, want.payload);
            end
          end
        end
      end
      if (err_valid) begin
        $error("unexpected error event class %0d", err.err_class);
        errors++;
      end
    end
  end

  function automatic void push_rec(rec_kind_e kind, tu_beat_e beat_kind, logic [TU_PAYLOAD_W-1:0] payload);
    tu_rec_t rec;
    rec.kind      = kind;
    rec.beat_kind = beat_kind;
    rec.payload   = payload;
    stim_q.push_back(rec);
  endfunction

  function automatic void expect_rec(rec_kind_e kind, resid_beat_e beat_kind, logic [8*RESID_W-1:0] payload);
    resid_rec_t rec;
    rec.kind      = kind;
    rec.beat_kind = beat_kind;
    rec.payload   = payload;
    expect_q.push_back(rec);
    expected++;
  endfunction

  // K_PIC beats with the fields nv_itq reads, then the picture's scaling-list beats
  function automatic void picture_beats(input rec_t pic_rec, input rec_t scaling[$]);
    pic_param_t pic;
    logic [PIC_PARAM_BEATS*PARAM_W-1:0] flat;
    param_beat_t beat;
    // slices.txt: POC, p010, then pic_param_t from width on
    pic = '0;
    pic.poc                  = poc_t'(pic_rec.values[0]);
    pic.width                = X_W'(pic_rec.values[2]);
    pic.height               = Y_W'(pic_rec.values[3]);
    pic.log2_ctb             = 3'(pic_rec.values[7]);
    pic.bit_depth_luma       = 4'(pic_rec.values[13]);
    pic.bit_depth_chroma     = 4'(pic_rec.values[14]);
    pic.pcm_enabled          = pic_rec.values[15][0];
    pic.pcm_bit_depth_luma   = 4'(pic_rec.values[16]);
    pic.pcm_bit_depth_chroma = 4'(pic_rec.values[17]);
    pic.scaling_list_enabled = pic_rec.values[23][0];
    flat = '0;
    flat[$bits(pic_param_t)-1:0] = pic;
    for (int i = 0; i < PIC_PARAM_BEATS; i++) begin
      beat       = '0;
      beat.aux   = AUX_ENTRY;
      beat.index = PARAM_IDX_W'(i);
      beat.word  = flat[PARAM_W*i +: PARAM_W];
      push_rec(K_PIC, TU_HEADER, TU_PAYLOAD_W'(beat));
    end
    foreach (scaling[i]) begin
      beat       = '0;
      beat.aux   = AUX_SCALING;
      beat.index = PARAM_IDX_W'(scaling[i].values[0]);
      beat.word  = PARAM_W'(scaling[i].values[1]);
      push_rec(K_AUX, TU_HEADER, TU_PAYLOAD_W'(beat));
    end
  endfunction

  task automatic load();
    rec_t pic_recs[$];
    rec_t scaling_q[$];
    rec_t scaling_of[$][$];
    int   p;
    stim_q.delete();
    expect_q.delete();
    expected = 0;

    read_file({dump, "/slices.txt"}, slice_recs);
    read_file({dump, "/tu.txt"}, tu_recs);
    read_file({dump, "/resid.txt"}, resid_recs);
    if (slice_recs.size() == 0 || tu_recs.size() == 0 || resid_recs.size() == 0) begin
      $error("a dump of %s is missing or empty", clip);
      errors++;
      return;
    end

    // pictures of slices.txt with their scaling beats
    foreach (slice_recs[i]) begin
      if (slice_recs[i].kind == "pic") begin
        if (pic_recs.size() != 0) begin
          scaling_of.push_back(scaling_q);
        end
        pic_recs.push_back(slice_recs[i]);
        scaling_q.delete();
      end else if (slice_recs[i].kind == "scaling") begin
        scaling_q.push_back(slice_recs[i]);
      end
    end
    if (pic_recs.size() != 0) begin
      scaling_of.push_back(scaling_q);
    end

    // the tu stream, one picture at each "pic" of tu.txt
    p = 0;
    foreach (tu_recs[i]) begin
      rec_t r;
      r = tu_recs[i];
      if (r.kind == "pic") begin
        if (p >= pic_recs.size()) begin
          $error("tu.txt has more pictures than slices.txt");
          errors++;
          return;
        end
        picture_beats(pic_recs[p], scaling_of[p]);
        p++;
      end else if (is_frame(r.kind)) begin
        push_rec(frame_kind(r.kind), TU_HEADER, TU_PAYLOAD_W'(frame_payload(r)));
      end else if (r.kind == "tu") begin
        push_rec(K_DATA, TU_HEADER, TU_PAYLOAD_W'(pack_wide(r, '{2, 6, 6, 3, 1, 1, 6, QP_W, 1, 1, 1, 1, 5},
                                                            $bits(tu_header_t), "tu")));
      end else if (r.kind == "coeff") begin
        push_rec(K_DATA, TU_COEFF, TU_PAYLOAD_W'(pack_wide(r, '{3, 3, 1, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16, 16,
                                                                16, 16, 16, 16, 16}, $bits(tu_coeff_t), "coeff")));
      end else if (r.kind == "pcm") begin
        push_rec(K_DATA, TU_PCM, TU_PAYLOAD_W'(pack_wide(r, '{1, SAMPLE_W, SAMPLE_W, SAMPLE_W, SAMPLE_W, SAMPLE_W,
                                                              SAMPLE_W, SAMPLE_W, SAMPLE_W}, $bits(tu_pcm_t), "pcm")));
      end else begin
        $error("tu.txt: unknown record %s", r.kind);
        errors++;
      end
    end

    // the expected resid stream; the picture start is not a record of it
    foreach (resid_recs[i]) begin
      rec_t r;
      r = resid_recs[i];
      if (r.kind == "pic") begin
        continue;
      end else if (is_frame(r.kind)) begin
        expect_rec(frame_kind(r.kind), RESID_TU, (8*RESID_W)'(frame_payload(r)));
      end else if (r.kind == "tu") begin
        expect_rec(K_DATA, RESID_TU, (8*RESID_W)'(pack_wide(r, '{2, 6, 6, 3, 1, 1}, $bits(resid_tu_t), "resid tu")));
      end else if (r.kind == "row") begin
        expect_rec(K_DATA, RESID_ROW, (8*RESID_W)'(pack_wide(r, '{16, 16, 16, 16, 16, 16, 16, 16}, 8 * RESID_W,
                                                              "row")));
      end else begin
        $error("resid.txt: unknown record %s", r.kind);
        errors++;
      end
    end
  endtask

  task automatic run_to_end();
    int idle;
    idle = 0;
    while (idle < 400) begin
      @(posedge clk);
      if (expect_q.size() == 0 && stim_q.size() == 0) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  // +clip=FILE, +dump=DIR; +damage=MODE:UNIT damages a copy of the clip first (dv/top/damage_clip.py);
  // +gap and +stall set the input gaps and output stalls in percent; +reset_at=N resets the unit after N
  // cycles and then sends the whole clip again from the first cycle after reset
  initial begin
    errors    = 0;
    checked   = 0;
    expected  = 0;
    cycle     = 0;
    in_gap    = 20;
    out_stall = 20;
    reset_at  = 0;
    rst_n     = 1'b0;
    dump = "model_dump";
    void'($value$plusargs("dump=%s", dump));
    void'($value$plusargs("gap=%d", in_gap));
    void'($value$plusargs("stall=%d", out_stall));
    void'($value$plusargs("reset_at=%d", reset_at));
    if (!prepare_clip("../..", dump, clip, model_clip)) begin
      errors++;
    end
    if (errors == 0) begin
      load();
    end
    $display("%s: %0d input records, %0d resid records expected", model_clip, stim_q.size(), expected);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    if (reset_at > 0) begin
      repeat (reset_at) @(posedge clk);
      if (expect_q.size() == 0) begin
        $error("the clip ended before the reset at cycle %0d", reset_at);
        errors++;
      end
      rst_n   = 1'b0;
      checked = 0;
      load();
      repeat (3) @(posedge clk);
      rst_n = 1'b1;
    end
    run_to_end();

    if (expect_q.size() != 0) begin
      $error("%0d expected records never came", expect_q.size());
      errors++;
    end
    errors += dump_faults;
    $display("checked %0d records", checked);
    if (errors == 0 && checked > 0 && checked == expected) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
