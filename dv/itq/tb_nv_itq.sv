module tb_nv_itq;
  import nv_pkg::*;

  import "DPI-C" function int itq_model_selftest();
  import "DPI-C" function void itq_model_list_byte(input int index, input int value);
  import "DPI-C" function void itq_model_tu(input int log2_size, input int comp, input int intra, input int qp,
                                            input int bit_depth, input int transform_skip, input int bypass,
                                            input int scaling_enabled, input int coeff[1024], output int resid[1024]);

  localparam longint WATCHDOG_CYCLES = 2_000_000;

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
  longint     cycle;
  int         in_gap;
  int         out_stall;
  string      test_name;

  // current picture
  int bit_depth_luma;
  int bit_depth_chroma;
  int pcm_depth_luma;
  int pcm_depth_chroma;
  int lists_on;

  // throughput probe
  longint ctu_end_cycles[$];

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
            $error("record %0d: got kind %0d beat %0d payload %h, want kind %0d beat %0d payload %h", checked,
                   resid.kind, resid.beat_kind, resid.payload, want.kind, want.beat_kind, want.payload);
          end
          if (resid.kind == K_CTU_END) begin
            ctu_end_cycles.push_back(cycle);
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
  endfunction

  function automatic void add_picture(int depth_luma, int depth_chroma, int lists);
    pic_param_t pic;
    logic [PIC_PARAM_BEATS*PARAM_W-1:0] flat;
    param_beat_t beat;
    bit_depth_luma   = depth_luma;
    bit_depth_chroma = depth_chroma;
    pcm_depth_luma   = $urandom_range(depth_luma, 5);
    pcm_depth_chroma = $urandom_range(depth_chroma, 5);
    lists_on         = lists;
    pic = '0;
    pic.width                = 13'd1920;
    pic.bit_depth_luma       = 4'(depth_luma);
    pic.bit_depth_chroma     = 4'(depth_chroma);
    pic.pcm_enabled          = 1'b1;
    pic.pcm_bit_depth_luma   = 4'(pcm_depth_luma);
    pic.pcm_bit_depth_chroma = 4'(pcm_depth_chroma);
    pic.scaling_list_enabled = 1'(lists);
    pic.transform_skip_enabled = 1'b1;
    flat = '0;
    flat[$bits(pic_param_t)-1:0] = pic;
    for (int i = 0; i < PIC_PARAM_BEATS; i++) begin
      beat       = '0;
      beat.index = 8'(i);
      beat.word  = flat[PARAM_W*i +: PARAM_W];
      push_rec(K_PIC, TU_HEADER, TU_PAYLOAD_W'(beat));
    end
    if (lists != 0) begin
      logic [7:0] bytes [1000];
      for (int k = 0; k < 1000; k++) begin
        bytes[k] = 8'($urandom_range(255, 1));
        itq_model_list_byte(k, int'(bytes[k]));
      end
      for (int b = 0; b < 125; b++) begin
        beat       = '0;
        beat.aux   = AUX_SCALING;
        beat.index = 8'(b);
        for (int k = 0; k < 8; k++) begin
          beat.word[8*k +: 8] = bytes[8*b + k];
        end
        push_rec(K_AUX, TU_HEADER, TU_PAYLOAD_W'(beat));
      end
    end
  endfunction

  function automatic void add_frame(rec_kind_e kind);
    ctu_info_t info;
    logic [TU_PAYLOAD_W-1:0] payload;
    info = '0;
    if (kind == K_CTU) begin
      info.job     = 4'($urandom_range(15));
      info.ctb_x   = 8'($urandom_range(255));
      info.ctb_y   = 8'($urandom_range(255));
      info.addr_rs = 16'($urandom);
      info.addr_ts = 16'($urandom);
    end
    payload = '0;
    payload[CTU_INFO_W-1:0] = info;
    push_rec(kind, TU_HEADER, payload);
    expect_rec(kind, RESID_TU, payload[8*RESID_W-1:0]);
  endfunction

  function automatic int draw_level(int style);
    int pick;
    pick = $urandom_range(99);
    if (style == 2) begin
      case ($urandom_range(3))
        0: return 32767;
        1: return -32768;
        2: return -32767;
        default: return $urandom_range(65535) - 32768;
      endcase
    end
    if (pick < 45) return 0;
    if (pick < 80) return $urandom_range(8) - 4;
    if (pick < 95) return $urandom_range(400) - 200;
    return $urandom_range(65535) - 32768;
  endfunction

  function automatic tu_header_t make_header(comp_e comp, int log2_size, int intra, int qp, int skip,
                                             int bypass, int cbf, int pcm, int groups);
    tu_header_t header;
    header = '0;
    header.cmd.comp              = comp;
    header.cmd.x                 = 6'($urandom_range((64 >> log2_size) - 1) << log2_size);
    header.cmd.y                 = 6'($urandom_range((64 >> log2_size) - 1) << log2_size);
    header.cmd.log2_size         = 3'(log2_size);
    header.cmd.cbf               = 1'(cbf);
    header.cmd.intra             = 1'(intra);
    header.cmd.intra_mode        = 6'($urandom_range(34));
    header.cmd.qp                = QP_W'(qp);
    header.cmd.transquant_bypass = 1'(bypass);
    header.cmd.pcm               = 1'(pcm);
    header.transform_skip        = 1'(skip);
    header.num_groups            = 5'(groups);
    return header;
  endfunction

  function automatic resid_tu_t resid_header(tu_header_t header, int zero);
    resid_tu_t tu_out;
    tu_out           = '0;
    tu_out.comp      = header.cmd.comp;
    tu_out.x         = header.cmd.x;
    tu_out.y         = header.cmd.y;
    tu_out.log2_size = header.cmd.log2_size;
    tu_out.zero      = 1'(zero);
    tu_out.pcm       = header.cmd.pcm;
    return tu_out;
  endfunction

  function automatic void expect_rows(int log2_size, int values[1024]);
    int size;
    logic [8*RESID_W-1:0] payload;
    size = 1 << log2_size;
    // eight residuals a beat in raster order, which puts two rows of a 4x4 block in one beat
    for (int k = 0; k < size * size; k += 8) begin
      payload = '0;
      for (int i = 0; i < 8; i++) begin
        payload[16*i +: 16] = 16'(values[k + i]);
      end
      expect_rec(K_DATA, RESID_ROW, payload);
    end
  endfunction

  // a transform block; cut > 0 stops after that many groups, as an abort does
  function automatic void add_tu(comp_e comp, int log2_size, int style, int cut);
    int size;
    int groups_per_side;
    int intra;
    int qp;
    int skip;
    int bypass;
    int depth;
    int coeff[1024];
    int resid_out[1024];
    int nonzero[64];
    int count;
    int sent;
    tu_header_t header;
    tu_coeff_t group;
    size            = 1 << log2_size;
    groups_per_side = size / 4;
    intra           = $urandom_range(1);
    depth           = comp == COMP_Y ? bit_depth_luma : bit_depth_chroma;
    qp              = $urandom_range(51 + 6 * (depth - 8));
    skip            = (log2_size == 2 && style != 3 && $urandom_range(3) == 0) ? 1 : 0;
    bypass          = (style == 3 || $urandom_range(9) == 0) ? 1 : 0;
    if (style == 2) begin
      qp = 51 + 6 * (depth - 8) - $urandom_range(3);
    end
    count = 0;
    for (int g = 0; g < groups_per_side * groups_per_side; g++) begin
      nonzero[g] = (style == 4 || $urandom_range(2) != 0) ? 1 : 0;
      count += nonzero[g];
    end
    if (count == 0) begin
      nonzero[0] = 1;
      count = 1;
    end
    for (int k = 0; k < 1024; k++) begin
      coeff[k] = 0;
    end
    header = make_header(comp, log2_size, intra, qp, skip, bypass, 1, 0, count);
    push_rec(K_DATA, TU_HEADER, TU_PAYLOAD_W'(header));
    expect_rec(K_DATA, RESID_TU, (8*RESID_W)'(resid_header(header, 0)));
    sent = 0;
    for (int g = groups_per_side * groups_per_side - 1; g >= 0; g--) begin
      if (nonzero[g] != 0 && (cut == 0 || sent < cut)) begin
        group = '0;
        group.group_x = 3'(g % groups_per_side);
        group.group_y = 3'(g / groups_per_side);
        sent++;
        group.last = sent == count;
        for (int j = 0; j < 4; j++) begin
          for (int i = 0; i < 4; i++) begin
            int level;
            level = style == 4 ? $urandom_range(2000) - 1000 : draw_level(style);
            group.coeff[4 * j + i] = 16'(level);
            coeff[(4 * (g / groups_per_side) + j) * size + 4 * (g % groups_per_side) + i] = level;
          end
        end
        push_rec(K_DATA, TU_COEFF, TU_PAYLOAD_W'(group));
      end
    end
    itq_model_tu(log2_size, int'(comp), intra, qp, depth, skip, bypass, lists_on, coeff, resid_out);
    expect_rows(log2_size, resid_out);
  endfunction

  function automatic void add_zero_tu(comp_e comp, int log2_size);
    tu_header_t header;
    header = make_header(comp, log2_size, $urandom_range(1), 30, 0, 0, 0, 0, 0);
    push_rec(K_DATA, TU_HEADER, TU_PAYLOAD_W'(header));
    expect_rec(K_DATA, RESID_TU, (8*RESID_W)'(resid_header(header, 1)));
  endfunction

  function automatic void add_pcm(comp_e comp, int log2_size, int cut);
    int size;
    int depth;
    int pcm_depth;
    int beats;
    int samples[1024];
    tu_header_t header;
    tu_pcm_t beat;
    size      = 1 << log2_size;
    depth     = comp == COMP_Y ? bit_depth_luma : bit_depth_chroma;
    pcm_depth = comp == COMP_Y ? pcm_depth_luma : pcm_depth_chroma;
    beats     = size * size / 8;
    header = make_header(comp, log2_size, 1, 30, 0, 0, 0, 1, 0);
    push_rec(K_DATA, TU_HEADER, TU_PAYLOAD_W'(header));
    expect_rec(K_DATA, RESID_TU, (8*RESID_W)'(resid_header(header, 0)));
    for (int b = 0; b < beats && (cut == 0 || b < cut); b++) begin
      beat = '0;
      beat.last = b == beats - 1;
      for (int i = 0; i < 8; i++) begin
        int value;
        value = $urandom_range((1 << pcm_depth) - 1);
        beat.sample[i] = SAMPLE_W'(value);
        samples[8 * b + i] = value << (depth - pcm_depth);
      end
      push_rec(K_DATA, TU_PCM, TU_PAYLOAD_W'(beat));
    end
    if (cut == 0) begin
      expect_rows(log2_size, samples);
    end else begin
      // rows of the beats that were sent
      for (int b = 0; b < cut; b++) begin
        logic [8*RESID_W-1:0] payload;
        payload = '0;
        for (int i = 0; i < 8; i++) begin
          payload[16*i +: 16] = 16'(samples[8 * b + i]);
        end
        expect_rec(K_DATA, RESID_ROW, payload);
      end
    end
  endfunction

  function automatic comp_e random_comp(int log2_size);
    if (log2_size == 5) begin
      return COMP_Y;
    end
    return comp_e'($urandom_range(2));
  endfunction

  task automatic run_to_end();
    int idle;
    idle = 0;
    while (idle < 200) begin
      @(posedge clk);
      if (expect_q.size() == 0 && stim_q.size() == 0 && !tu_valid) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  initial begin
    int seed_value;
    errors    = 0;
    checked   = 0;
    cycle     = 0;
    in_gap    = 20;
    out_stall = 20;
    rst_n     = 1'b0;
    tu_valid  = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "flat";
    end
    if (itq_model_selftest() != 0) begin
      $error("reference model matrix check failed");
      errors++;
    end

    case (test_name)
      "flat": begin
        add_picture(8, 8, 0);
        for (int c = 0; c < 6; c++) begin
          add_frame(K_CTU);
          for (int t = 0; t < 20; t++) begin
            int log2_size;
            log2_size = $urandom_range(5, 2);
            add_tu(random_comp(log2_size), log2_size, 0, 0);
          end
          add_frame(K_CTU_END);
        end
        add_frame(K_PIC_END);
      end
      "lists": begin
        for (int p = 0; p < 3; p++) begin
          add_picture(p == 1 ? 8 : 10, p == 2 ? 8 : 10, 1);
          for (int c = 0; c < 3; c++) begin
            add_frame(K_CTU);
            for (int t = 0; t < 24; t++) begin
              int log2_size;
              log2_size = $urandom_range(5, 2);
              add_tu(random_comp(log2_size), log2_size, 0, 0);
            end
            add_frame(K_CTU_END);
          end
          add_frame(K_PIC_END);
        end
      end
      "skip_bypass": begin
        add_picture(10, 10, 1);
        add_frame(K_CTU);
        for (int t = 0; t < 120; t++) begin
          int log2_size;
          log2_size = $urandom_range(5, 2);
          case ($urandom_range(3))
            0: add_tu(random_comp(log2_size), log2_size, 3, 0);
            1: add_zero_tu(random_comp(log2_size), log2_size);
            default: add_tu(random_comp(2), 2, 0, 0);
          endcase
        end
        add_frame(K_CTU_END);
        add_frame(K_PIC_END);
      end
      "clipping": begin
        add_picture(8, 10, 0);
        add_frame(K_CTU);
        for (int t = 0; t < 60; t++) begin
          int log2_size;
          log2_size = $urandom_range(5, 2);
          add_tu(random_comp(log2_size), log2_size, 2, 0);
        end
        add_frame(K_CTU_END);
        add_picture(10, 10, 1);
        add_frame(K_CTU);
        for (int t = 0; t < 60; t++) begin
          int log2_size;
          log2_size = $urandom_range(5, 2);
          add_tu(random_comp(log2_size), log2_size, 2, 0);
        end
        add_frame(K_CTU_END);
        add_frame(K_PIC_END);
      end
      "pcm_abort": begin
        add_picture(10, 9, 0);
        for (int c = 0; c < 8; c++) begin
          add_frame(K_CTU);
          for (int t = 0; t < 10; t++) begin
            int log2_size;
            log2_size = $urandom_range(5, 2);
            case ($urandom_range(2))
              0: add_pcm(random_comp(log2_size), log2_size, 0);
              1: add_zero_tu(random_comp(log2_size), log2_size);
              default: add_tu(random_comp(log2_size), log2_size, 0, 0);
            endcase
          end
          // every other CTU ends in an abort inside a block
          if (c % 2 == 1) begin
            if (c % 4 == 1) begin
              add_tu(COMP_Y, 4, 4, 3);
            end else begin
              add_pcm(COMP_CB, 3, 2);
            end
            add_frame(K_ABORT);
          end else begin
            add_frame(K_CTU_END);
          end
        end
        add_frame(K_PIC_END);
      end
      "throughput": begin
        in_gap    = 0;
        out_stall = 0;
        add_picture(8, 8, 0);
        for (int c = 0; c < 6; c++) begin
          add_frame(K_CTU);
          for (int q = 0; q < 4; q++) begin
            add_tu(COMP_Y, 5, 4, 0);
            add_tu(COMP_CB, 4, 4, 0);
            add_tu(COMP_CR, 4, 4, 0);
          end
          add_frame(K_CTU_END);
        end
        add_frame(K_PIC_END);
      end
      "throughput_small": begin
        // every block 4x4 and fully coded: 256 luma and 128 chroma blocks a CTU
        in_gap    = 0;
        out_stall = 0;
        add_picture(8, 8, 0);
        for (int c = 0; c < 6; c++) begin
          add_frame(K_CTU);
          for (int q = 0; q < 64; q++) begin
            for (int b = 0; b < 4; b++) begin
              add_tu(COMP_Y, 2, 4, 0);
            end
            add_tu(COMP_CB, 2, 4, 0);
            add_tu(COMP_CR, 2, 4, 0);
          end
          add_frame(K_CTU_END);
        end
        add_frame(K_PIC_END);
      end
      "backpressure": begin
        in_gap    = 60;
        out_stall = 70;
        add_picture(10, 8, 1);
        for (int c = 0; c < 3; c++) begin
          add_frame(K_CTU);
          for (int t = 0; t < 24; t++) begin
            int log2_size;
            log2_size = $urandom_range(5, 2);
            case ($urandom_range(3))
              0: add_pcm(random_comp(log2_size), log2_size, 0);
              1: add_zero_tu(random_comp(log2_size), log2_size);
              default: add_tu(random_comp(log2_size), log2_size, 0, 0);
            endcase
          end
          add_frame(K_CTU_END);
        end
        add_frame(K_PIC_END);
      end
      "reset_mid": begin
        add_picture(10, 10, 1);
        add_frame(K_CTU);
        for (int t = 0; t < 40; t++) begin
          int log2_size;
          log2_size = $urandom_range(5, 2);
          add_tu(random_comp(log2_size), log2_size, 0, 0);
        end
        add_frame(K_CTU_END);
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    if (test_name == "reset_mid") begin
      // reset in the middle of traffic, then decode a fresh picture from the first cycle after it
      repeat (700) @(posedge clk);
      rst_n = 1'b0;
      stim_q.delete();
      expect_q.delete();
      repeat (3) @(posedge clk);
      add_picture(8, 8, 1);
      add_frame(K_CTU);
      for (int t = 0; t < 40; t++) begin
        int log2_size;
        log2_size = $urandom_range(5, 2);
        add_tu(random_comp(log2_size), log2_size, 0, 0);
      end
      add_frame(K_CTU_END);
      add_frame(K_PIC_END);
      rst_n = 1'b1;
    end
    run_to_end();

    if (test_name == "throughput_small") begin
      longint per_ctu;
      per_ctu = (ctu_end_cycles[5] - ctu_end_cycles[1]) / 4;
      $display("throughput: %0d cycles per 64x64 CTU of 4x4 blocks (stage limit 2300)", per_ctu);
      if (per_ctu > 2300) begin
        $error("CTU takes %0d cycles, more than the 2300-cycle stage limit", per_ctu);
        errors++;
      end
    end
    if (test_name == "throughput") begin
      longint per_ctu;
      // steady state between the second and the last CTU
      per_ctu = (ctu_end_cycles[5] - ctu_end_cycles[1]) / 4;
      $display("throughput: %0d cycles per fully coded 64x64 CTU (768 coefficient beats and 14 records)", per_ctu);
      if (per_ctu > 782) begin
        $error("CTU takes %0d cycles, more than its 782 output beats", per_ctu);
        errors++;
      end
    end

    if (expect_q.size() != 0) begin
      $error("%0d expected records never came", expect_q.size());
      errors++;
    end
    $display("checked %0d records", checked);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
