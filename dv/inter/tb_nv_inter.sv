module tb_nv_inter;

  import nv_pkg::*;
  import nv_axi_pkg::*;

  import "DPI-C" function void model_init(input int seed, input int width, input int height, input int pitch,
                                          input int p010, input int bd_luma, input int bd_chroma,
                                          input longint base0, input longint base1);
  import "DPI-C" function int model_mem_byte(input longint addr);
  import "DPI-C" function void model_set_weight(input int list, input int comp, input int weight, input int offset);
  import "DPI-C" function void model_predict(input int x, input int y, input int w, input int h, input int pred_l0,
                                             input int pred_l1, input int pic0, input int pic1, input int grey0,
                                             input int grey1, input int mv0x, input int mv0y, input int mv1x,
                                             input int mv1y, input int explicit_wp, input int luma_denom,
                                             input int chroma_denom, input int idx0, input int idx1);
  import "DPI-C" function int model_out(input int index);

  localparam int unsigned WATCHDOG = 3_000_000;
  localparam longint BASE0 = 64'h0001_0000;
  localparam longint BASE1 = 64'h0040_0000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = ~i_clk;

  logic         mv_valid;
  logic         mv_ready;
  mv_rec_t      mv;
  logic         req_valid;
  logic         req_ready;
  mem_rd_req_t  req;
  logic         data_valid;
  mem_rd_data_t data;
  watermark_t   wm;
  logic         ipred_valid;
  logic         ipred_ready;
  ipred_rec_t   ipred;
  logic         err_valid;
  err_event_t   err;

  nv_inter #(
    .NUM_STREAMS(16),
    .MAX_PIC_WIDTH(4096),
    .MAX_PIC_HEIGHT(2176),
    .MAX_BIT_DEPTH(10)
  ) dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_mv_valid(mv_valid),
    .o_mv_ready(mv_ready),
    .i_mv(mv),
    .o_ref_rd_req_valid(req_valid),
    .i_ref_rd_req_ready(req_ready),
    .o_ref_rd_req(req),
    .i_ref_rd_data_valid(data_valid),
    .i_ref_rd_data(data),
    .i_wm(wm),
    .o_ipred_valid(ipred_valid),
    .i_ipred_ready(ipred_ready),
    .o_ipred(ipred),
    .o_err_valid(err_valid),
    .o_err(err)
  );

  // test settings
  string test_name;
  int    width;
  int    height;
  int    pitch;
  int    p010;
  int    bit_depth;
  int    explicit_wp;
  int    num_pus;
  int    stall_pct;
  int    errors;
  int    checked_pus;
  int    reads;
  longint cycles;

  typedef struct {
    int ctb_x;
    mv_pu_t pu;
  } sent_pu_t;

  int       wm_rows;
  int       error_after;
  int       bus_errors_seen;
  logic     mem_reset;

  sent_pu_t sent_q[$];
  rec_kind_e kind_q[$];

  // memory: per-ID queues, random latency, IDs served in random order with beats interleaved
  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    longint due;
    logic [2:0] id;
    logic   error;
  } mem_req_t;

  mem_req_t id_q[8][$];
  int       outstanding[8];

  always_ff @(posedge i_clk) begin
    req_ready <= i_rst_n && ($urandom_range(99) < 80);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && req_valid && req_ready) begin
      mem_req_t r;
      r.addr  = longint'(req.addr);
      r.beats = int'(req.len) + 1;
      r.sent  = 0;
      r.due   = cycles + longint'($urandom_range(400, 50));
      r.id    = req.sub_id;
      r.error = error_after != 0 && (reads == error_after || reads == error_after + 7);
      if (req.addr[4:0] != 5'd0) begin
        $error("read address %h not 32-byte aligned", req.addr);
        errors++;
      end
      if ((req.addr >> 12) != ((req.addr + 40'(32 * r.beats) - 1) >> 12)) begin
        $error("read at %h of %0d beats crosses 4 KB", req.addr, r.beats);
        errors++;
      end
      if (wm.active) begin
        longint rel;
        int     row;
        rel = longint'(req.addr) - BASE0;
        if (rel >= 0 && rel < longint'(pitch * height)) begin
          row = int'(rel / pitch);
          if (row >= int'(wm.sample_rows)) begin
            $error("luma row %0d read above the watermark %0d", row, wm.sample_rows);
            errors++;
          end
        end else if (rel >= longint'(pitch * height) && rel < longint'(pitch * height * 3 / 2)) begin
          row = int'((rel - longint'(pitch * height)) / pitch);
          if (2 * row + 2 > int'(wm.sample_rows)) begin
            $error("chroma row %0d read above the watermark %0d", row, wm.sample_rows);
            errors++;
          end
        end
      end
      id_q[req.sub_id].push_back(r);
      outstanding[req.sub_id]++;
      reads++;
      if (outstanding[req.sub_id] > int'(CREDITS_PER_REF)) begin
        $error("ID %0d has %0d reads outstanding", req.sub_id, outstanding[req.sub_id]);
        errors++;
      end
    end
  end

  always @(posedge i_clk) begin
    int due_ids[$];
    due_ids.delete();
    data_valid <= 1'b0;
    if (!i_rst_n) begin
      for (int id = 0; id < 8; id++) begin
        id_q[id].delete();
        outstanding[id] = 0;
      end
    end
    if (i_rst_n) begin
      for (int id = 0; id < 8; id++) begin
        if (id_q[id].size() != 0 && id_q[id][0].due <= cycles) begin
          due_ids.push_back(id);
        end
      end
      if (due_ids.size() != 0) begin
        int id;
        mem_rd_data_t beat;
        id = due_ids[$urandom_range(due_ids.size() - 1)];
        beat.sub_id = 3'(id);
        beat.error  = id_q[id][0].error;
        for (int b = 0; b < 32; b++) begin
          beat.data[8*b +: 8] = 8'(model_mem_byte(id_q[id][0].addr + longint'(32 * id_q[id][0].sent + b)));
        end
        id_q[id][0].sent++;
        beat.last = id_q[id][0].sent == id_q[id][0].beats;
        if (beat.last) begin
          void'(id_q[id].pop_front());
          outstanding[id]--;
        end
        if (beat.error) begin
          beat.data = '0;
        end
        data_valid <= 1'b1;
        data       <= beat;
      end
    end
  end

  // the watermark of a reference still being written climbs a row every few cycles
  always @(posedge i_clk) begin
    if (wm.active && cycles % 6 == 0 && int'(wm.sample_rows) < height) begin
      wm.sample_rows <= wm.sample_rows + 1'b1;
    end
  end

  // output checker
  int        beat_index;
  int        pu_luma_beats;
  int        pu_total_beats;
  sent_pu_t  cur;
  logic      in_pu;

  always_ff @(posedge i_clk) begin
    ipred_ready <= i_rst_n && ($urandom_range(99) >= stall_pct);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && ipred_valid && ipred_ready) begin
      if (ipred.kind == K_DATA && ipred.beat_kind == IPRED_PU) begin
        ipred_pu_t head;
        head = ipred_pu_t'(ipred.payload[$bits(ipred_pu_t)-1:0]);
        if (in_pu || sent_q.size() == 0) begin
          $error("unexpected PU header");
          errors++;
        end else begin
          cur = sent_q.pop_front();
          if (head.x != cur.pu.x || head.y != cur.pu.y || head.w != cur.pu.w || head.h != cur.pu.h) begin
            $error("PU header %0d,%0d %0dx%0d, expected %0d,%0d %0dx%0d", head.x, head.y, head.w, head.h,
                   cur.pu.x, cur.pu.y, cur.pu.w, cur.pu.h);
            errors++;
          end
          model_predict(cur.ctb_x * 64 + int'(cur.pu.x), int'(cur.pu.y), int'(cur.pu.w), int'(cur.pu.h),
                        int'(cur.pu.pred_l0), int'(cur.pu.pred_l1), int'(cur.pu.ref_l0.slot), int'(cur.pu.ref_l1.slot),
                        int'(cur.pu.ref_l0.grey), int'(cur.pu.ref_l1.grey), int'(cur.pu.mv_l0.x), int'(cur.pu.mv_l0.y),
                        int'(cur.pu.mv_l1.x), int'(cur.pu.mv_l1.y), explicit_wp, 3, 2, 0, 0);
          if ($test$plusargs("trace")) begin
            $display("PU %0d: %0d,%0d %0dx%0d l0 %0d slot %0d mv %0d,%0d l1 %0d slot %0d mv %0d,%0d", checked_pus,
                     cur.pu.x, cur.pu.y, cur.pu.w, cur.pu.h, cur.pu.pred_l0, cur.pu.ref_l0.slot, cur.pu.mv_l0.x,
                     cur.pu.mv_l0.y, cur.pu.pred_l1, cur.pu.ref_l1.slot, cur.pu.mv_l1.x, cur.pu.mv_l1.y);
          end
          in_pu          = 1'b1;
          beat_index     = 0;
          pu_luma_beats  = int'(cur.pu.h) * ((int'(cur.pu.w) + 7) / 8);
          pu_total_beats = pu_luma_beats + int'(cur.pu.h) / 2 * ((int'(cur.pu.w) + 7) / 8);
        end
      end else if (ipred.kind == K_DATA) begin
        if (!in_pu) begin
          $error("sample beat outside a PU");
          errors++;
        end else begin
          int w;
          int h;
          w = int'(cur.pu.w);
          h = int'(cur.pu.h);
          if (beat_index < pu_luma_beats) begin
            int row;
            int seg;
            row = beat_index / ((w + 7) / 8);
            seg = beat_index % ((w + 7) / 8);
            for (int i = 0; i < 8; i++) begin
              if (seg * 8 + i < w) begin
                int got;
                int want;
                got  = int'(ipred.payload[SAMPLE_W*i +: SAMPLE_W]);
                want = model_out(row * w + seg * 8 + i);
                if (got != want && error_after == 0) begin
                  if (errors < 20) begin
                    $error("PU %0d luma (%0d,%0d): got %0d, expected %0d", checked_pus, seg * 8 + i, row, got, want);
                  end
                  errors++;
                end
              end
            end
          end else begin
            int row;
            int seg;
            int rel;
            rel = beat_index - pu_luma_beats;
            row = rel / ((w + 7) / 8);
            seg = rel % ((w + 7) / 8);
            for (int i = 0; i < 8; i++) begin
              if (seg * 4 + i / 2 < w / 2) begin
                int got;
                int want;
                got  = int'(ipred.payload[SAMPLE_W*i +: SAMPLE_W]);
                want = model_out(w * h + row * w + seg * 8 + i);
                if (got != want && error_after == 0) begin
                  if (errors < 20) begin
                    $error("PU %0d chroma %0s (%0d,%0d): got %0d, expected %0d", checked_pus, i % 2 ? "Cr" : "Cb",
                           seg * 4 + i / 2, row, got, want);
                  end
                  errors++;
                end
              end
            end
          end
          beat_index++;
          if (beat_index == pu_total_beats) begin
            in_pu = 1'b0;
            checked_pus++;
          end
        end
      end else begin
        rec_kind_e want;
        if (kind_q.size() == 0) begin
          $error("unexpected record kind %s", ipred.kind.name());
          errors++;
        end else begin
          want = kind_q.pop_front();
          if (want != ipred.kind || in_pu) begin
            $error("record kind %s, expected %s", ipred.kind.name(), want.name());
            errors++;
          end
        end
      end
    end
  end

  // stimulus
  task automatic send(input rec_kind_e kind, input logic [MV_PAYLOAD_W-1:0] payload);
    mv.kind    <= kind;
    mv.payload <= payload;
    mv_valid   <= 1'b1;
    @(posedge i_clk);
    while (!mv_ready) begin
      @(posedge i_clk);
    end
    mv_valid <= 1'b0;
  endtask

  task automatic send_param(input rec_kind_e kind, input aux_kind_e aux, input int index, input logic [63:0] word);
    param_beat_t beat;
    beat.aux   = aux;
    beat.index = PARAM_IDX_W'(index);
    beat.word  = word;
    send(kind, MV_PAYLOAD_W'(beat));
  endtask

  pic_param_t   pic;
  slice_param_t slice;
  weight_t      weights [2];

  task automatic send_headers(input slice_type_e slice_type);
    logic [PIC_PARAM_BEATS*64-1:0]   pic_bits;
    logic [SLICE_PARAM_BEATS*64-1:0] slice_bits;
    pic = '0;
    pic.job              = 4'd3;
    pic.width            = X_W'(width);
    pic.height           = Y_W'(height);
    pic.log2_ctb         = 3'd6;
    pic.bit_depth_luma   = 4'(bit_depth);
    pic.bit_depth_chroma = 4'(bit_depth);
    pic.p010             = p010 != 0;
    pic.weighted_pred    = explicit_wp != 0;
    pic.weighted_bipred  = explicit_wp != 0;
    for (int s = 0; s < 2; s++) begin
      pic.refs[s].valid       = 1'b1;
      pic.refs[s].pitch       = PITCH_W'(pitch);
      pic.refs[s].ref_luma_base   = s == 0 ? addr_t'(BASE0) : addr_t'(BASE1);
      pic.refs[s].ref_chroma_base = pic.refs[s].ref_luma_base + addr_t'(pitch * height);
      pic.refs[s].poc         = 32'(s * 2);
    end
    if (wm.active) begin
      pic.refs[0].in_flight = 1'b1;
      pic.refs[0].job       = wm.job;
    end
    slice = '0;
    slice.slice_type               = slice_type;
    slice.luma_log2_weight_denom   = 3'd3;
    slice.chroma_log2_weight_denom = 3'd2;
    slice.weights_present          = explicit_wp != 0;
    pic_bits   = '0;
    slice_bits = '0;
    pic_bits[$bits(pic_param_t)-1:0]     = pic;
    slice_bits[$bits(slice_param_t)-1:0] = slice;
    for (int i = 0; i < int'(PIC_PARAM_BEATS); i++) begin
      send_param(K_PIC, AUX_ENTRY, i, pic_bits[64*i +: 64]);
    end
    for (int i = 0; i < int'(SLICE_PARAM_BEATS); i++) begin
      send_param(K_SLICE, AUX_ENTRY, i, slice_bits[64*i +: 64]);
    end
    if (explicit_wp != 0) begin
      for (int l = 0; l < 2; l++) begin
        weights[l].luma_weight = 9'(8 + $urandom_range(20) - 10);
        weights[l].luma_offset = 11'($urandom_range(60) - 30);
        weights[l].cb_weight   = 9'(4 + $urandom_range(8) - 4);
        weights[l].cb_offset   = 12'($urandom_range(40) - 20);
        weights[l].cr_weight   = 9'(4 + $urandom_range(8) - 4);
        weights[l].cr_offset   = 12'($urandom_range(40) - 20);
        model_set_weight(l, 0, int'(weights[l].luma_weight), int'(weights[l].luma_offset));
        model_set_weight(l, 1, int'(weights[l].cb_weight), int'(weights[l].cb_offset));
        model_set_weight(l, 2, int'(weights[l].cr_weight), int'(weights[l].cr_offset));
        // every reference index of a list carries the same weights here
        for (int r = 0; r < 2; r++) begin
          send_param(K_AUX, AUX_WEIGHT, 16 * l + r, 64'(weights[l]));
        end
      end
    end
  endtask

  task automatic send_ctu(input int ctb_x);
    ctu_info_t info;
    info = '0;
    info.job   = 4'd3;
    info.ctb_x = CTB_X_W'(ctb_x);
    send(K_CTU, MV_PAYLOAD_W'(info));
    kind_q.push_back(K_CTU);
  endtask

  task automatic send_pu(input int ctb_x, input mv_pu_t pu);
    sent_pu_t s;
    s.ctb_x = ctb_x;
    s.pu    = pu;
    sent_q.push_back(s);
    send(K_DATA, MV_PAYLOAD_W'(pu));
  endtask

  task automatic end_ctu();
    send(K_CTU_END, '0);
    kind_q.push_back(K_CTU_END);
  endtask

  // a random PU that fits the CTB
  function automatic mv_pu_t random_pu(input int mv_range, input logic same_pic, input logic allow_bi);
    mv_pu_t pu;
    int sizes_w [10] = '{8, 16, 32, 64, 8, 4, 16, 12, 32, 16};
    int sizes_h [10] = '{8, 16, 32, 64, 4, 8, 8, 16, 16, 4};
    int k;
    k = $urandom_range(9);
    pu = '0;
    pu.w = 7'(sizes_w[k]);
    pu.h = 7'(sizes_h[k]);
    pu.x = 6'(4 * $urandom_range((64 - sizes_w[k]) / 4));
    pu.y = 6'(4 * $urandom_range((64 - sizes_h[k]) / 4));
    case ($urandom_range(2))
      0: pu.pred_l0 = 1'b1;
      1: pu.pred_l1 = 1'b1;
      default: begin
        pu.pred_l0 = 1'b1;
        pu.pred_l1 = allow_bi && sizes_w[k] + sizes_h[k] != 12;
      end
    endcase
    pu.ref_l0.slot = same_pic ? 4'd0 : 4'($urandom_range(1));
    pu.ref_l1.slot = same_pic ? 4'd0 : 4'($urandom_range(1));
    pu.mv_l0.x = 16'($signed($urandom_range(2 * mv_range)) - mv_range);
    pu.mv_l0.y = 16'($signed($urandom_range(2 * mv_range)) - mv_range);
    pu.mv_l1.x = 16'($signed($urandom_range(2 * mv_range)) - mv_range);
    pu.mv_l1.y = 16'($signed($urandom_range(2 * mv_range)) - mv_range);
    pu.last_in_cu = 1'b1;
    return pu;
  endfunction

  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > longint'(WATCHDOG)) begin
      $error("watchdog: %0d cycles, %0d of %0d PUs checked", cycles, checked_pus, num_pus);
      $display("TEST FAILED");
      $finish;
    end
    if (err_valid) begin
      if (error_after != 0 && err.err_class == ERR_BUS && err.job == 4'd3) begin
        bus_errors_seen++;
      end else begin
        $error("unexpected error event class %s", err.err_class.name());
        errors++;
      end
    end
  end

  initial begin
    mv_valid    = 1'b0;
    mv          = '0;
    wm          = '0;
    errors      = 0;
    checked_pus = 0;
    reads       = 0;
    cycles      = 0;
    in_pu       = 1'b0;
    for (int id = 0; id < 8; id++) begin
      outstanding[id] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "basic8";
    end
    width       = 136;
    height      = 72;
    pitch       = 192;
    p010        = 0;
    bit_depth   = 8;
    explicit_wp = 0;
    num_pus     = 40;
    stall_pct   = 20;
    case (test_name)
      "p010_weighted": begin
        p010 = 1; bit_depth = 10; explicit_wp = 1; pitch = 320;
      end
      "far_same_pic", "bi64_10bit", "small_bi": begin
        p010 = 1; bit_depth = 10; pitch = 320;
      end
      default: ;
    endcase
    wm_rows     = 0;
    error_after = 0;
    bus_errors_seen = 0;
    if (test_name == "watermark") begin
      wm.active      = 1'b1;
      wm.job         = 4'd9;
      wm.sample_rows = '0;
    end
    if (test_name == "bus_error") begin
      error_after = 30;
    end
    model_init(1, width, height, pitch, p010, bit_depth, bit_depth, BASE0, BASE1);
    repeat (4) @(posedge i_clk);
    i_rst_n = 1'b1;
    @(posedge i_clk);

    if (test_name == "reset_mid") begin
      // traffic that reset cuts off, then the same picture again from the first cycle after reset
      send_headers(SLICE_B);
      send_ctu(0);
      for (int n = 0; n < 4; n++) begin
        send_pu(0, random_pu(96, 1'b0, 1'b1));
      end
      repeat (300) @(posedge i_clk);
      i_rst_n  = 1'b0;
      mv_valid <= 1'b0;
      repeat (3) @(posedge i_clk);
      sent_q.delete();
      kind_q.delete();
      in_pu       = 1'b0;
      checked_pus = 0;
      i_rst_n     = 1'b1;
      num_pus     = 20;
    end
    send_headers(SLICE_B);
    case (test_name)
      "far_same_pic": begin
        // both lists on one picture, vectors thousands of samples outside it
        num_pus = 6;
        send_ctu(1);
        for (int n = 0; n < num_pus; n++) begin
          mv_pu_t pu;
          pu = random_pu(40, 1'b1, 1'b1);
          pu.pred_l0 = 1'b1;
          pu.pred_l1 = 1'b1;
          pu.w = 7'd16;
          pu.h = 7'd16;
          pu.x = 6'(16 * (n % 4));
          pu.y = 6'(16 * (n / 4));
          pu.mv_l0.x = n[0] ? 16'sd30001 : -16'sd30001;
          pu.mv_l0.y = n[1] ? -16'sd9003 : 16'sd9002;
          pu.mv_l1.x = n[1] ? 16'sd4097 : -16'sd32768;
          pu.mv_l1.y = n[0] ? 16'sd32767 : -16'sd2051;
          send_pu(1, pu);
        end
        end_ctu();
      end
      "bi64_10bit": begin
        num_pus = 3;
        send_ctu(0);
        for (int n = 0; n < num_pus; n++) begin
          mv_pu_t pu;
          pu = '0;
          pu.w = 7'd64;
          pu.h = 7'd64;
          pu.pred_l0 = 1'b1;
          pu.pred_l1 = 1'b1;
          pu.ref_l0.slot = 4'd0;
          pu.ref_l1.slot = 4'd1;
          pu.mv_l0 = '{x: 16'sd37 + 16'(n), y: -16'sd13};
          pu.mv_l1 = '{x: -16'sd22, y: 16'sd31 - 16'(2 * n)};
          pu.last_in_cu = 1'b1;
          send_pu(0, pu);
        end
        end_ctu();
      end
      "small_bi": begin
        // a CTB of sixteen 16x16 bi-predicted PUs with uniform fractional motion: the read-bound case
        num_pus = 16;
        send_ctu(0);
        for (int n = 0; n < num_pus; n++) begin
          mv_pu_t pu;
          pu = '0;
          pu.w = 7'd16;
          pu.h = 7'd16;
          pu.x = 6'(16 * (n % 4));
          pu.y = 6'(16 * (n / 4));
          pu.pred_l0 = 1'b1;
          pu.pred_l1 = 1'b1;
          pu.ref_l0.slot = 4'd0;
          pu.ref_l1.slot = 4'd1;
          pu.mv_l0 = '{x: 16'sd13, y: -16'sd6};
          pu.mv_l1 = '{x: -16'sd9, y: 16'sd5};
          pu.last_in_cu = 1'b1;
          send_pu(0, pu);
        end
        end_ctu();
      end
      "abort": begin
        // an aborted CTB's PUs still go out, followed by the abort record, then the next CTB as usual
        num_pus = 6;
        send_ctu(0);
        for (int n = 0; n < 3; n++) begin
          send_pu(0, random_pu(64, 1'b0, 1'b1));
        end
        send(K_ABORT, '0);
        kind_q.push_back(K_ABORT);
        send_ctu(1);
        for (int n = 0; n < 3; n++) begin
          send_pu(1, random_pu(64, 1'b0, 1'b1));
        end
        end_ctu();
      end
      "grey": begin
        num_pus = 8;
        send_ctu(0);
        for (int n = 0; n < num_pus; n++) begin
          mv_pu_t pu;
          pu = random_pu(64, 1'b0, 1'b1);
          pu.ref_l0.grey = n[0];
          pu.ref_l1.grey = n[1];
          send_pu(0, pu);
        end
        end_ctu();
      end
      default: begin
        for (int c = 0; c < 2; c++) begin
          send_ctu(c);
          for (int n = 0; n < num_pus / 2; n++) begin
            send_pu(c, random_pu(test_name == "p010_weighted" ? 200 : 96, 1'b0, 1'b1));
          end
          end_ctu();
        end
      end
    endcase
    send(K_PIC_END, '0);
    kind_q.push_back(K_PIC_END);

    wait (kind_q.size() == 0 && sent_q.size() == 0 && !in_pu);
    repeat (20) @(posedge i_clk);
    $display("%0d PUs checked, %0d reads, %0d cycles", checked_pus, reads, cycles);
    if (error_after != 0 && bus_errors_seen == 0) begin
      $error("no bus error reported");
      errors++;
    end
    if (errors == 0 && checked_pus == num_pus) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
