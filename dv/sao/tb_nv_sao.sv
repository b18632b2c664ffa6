module tb_nv_sao;
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_dbf_pkg::*;
  import tb_model_pkg::param_beats;

  localparam int MAX_W = 2048;
  localparam int MAX_H = 512;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  // write beats of the output and the reference copy for a 10-bit 64x64 CTU
  localparam int BEAT_BUDGET = 768;

  `include "bench_util.svh"

  logic     dbk_valid;
  logic     dbk_ready;
  dbk_rec_t dbk;

  `include "sao_dut.svh"

  int width;
  int height;
  int log2_ctb;
  int size;
  int bd_luma;
  int bd_chroma;
  int width_ctbs;
  int height_ctbs;
  int stall_percent;
  int errors;
  int job;

  int pic_in[3][MAX_H][MAX_W];

  dbk_rec_t dbk_queue[$];

  `include "sao_bench.svh"
  `include "../dbf/model_dump.svh"
  `include "sao_model.svh"
  `include "sao_stimulus.svh"

  function automatic int expected_sample(int c, int x, int y);
    return expected[c][y][x];
  endfunction

  function automatic string sample_note(int c, int x, int y);
    return $sformatf(" (input %0d)", pic_in[c][y][x]);
  endfunction

  task automatic build();
    pic_param_t pic;
    int slice_addr;
    int across;
    pic = host_picture(job);
    pic.p010 = 1'(p010);
    pic.width = X_W'(width);
    pic.height = Y_W'(height);
    pic.width_ctbs = CTB_X_W'(width_ctbs);
    pic.height_ctbs = CTB_Y_W'(height_ctbs);
    pic.log2_ctb = 3'(log2_ctb);
    pic.bit_depth_luma = 4'(bd_luma);
    pic.bit_depth_chroma = 4'(bd_chroma);
    push_pic_beats(pic);

    // deblocked picture: smooth areas with noise, so that band and edge offsets both apply
    for (int c = 0; c < 3; c++) begin
      for (int y = 0; y < (c ? height / 2 : height); y++) begin
        for (int x = 0; x < (c ? width / 2 : width); x++) begin
          int value;
          value = ((x * 3 + y * 5) % 200 + rand_range(-3, 3)) << (bd_luma - 8);
          pic_in[c][y][x] = value < 0 ? 0 : (value > (1 << bd_luma) - 1 ? (1 << bd_luma) - 1 : value);
        end
      end
    end

    slice_addr = 0;
    across = 1;
    for (int cy = 0; cy < height_ctbs; cy++) begin
      for (int cx = 0; cx < width_ctbs; cx++) begin
        int addr = cy * width_ctbs + cx;
        ctu_info_t info;
        nv_dbf_pkg::dbk_ctb_t ctb;
        nv_dbf_pkg::dbk_mask_t mask;

        if (addr > 0 && $urandom_range(5) == 0) begin
          slice_addr = addr;
          across = $urandom_range(1);
        end
        ctb = '0;
        ctb.slice_addr_rs = ctb_addr_t'(slice_addr);
        ctb.lf_across_slices = 1'(across);
        ctb.tile_idx = '0;
        // SAO off: random offsets whose type is 0, so the written picture must equal the input
        ctb.sao = sao_param_t'({$urandom, $urandom, $urandom, $urandom});
        ctb.sao.luma.type_idx = 2'd0;
        ctb.sao.cb.type_idx = 2'd0;
        ctb.sao.cr.type_idx = 2'd0;
        mask.keep = $urandom_range(7) == 0 ? {$urandom, $urandom} : 64'd0;

        info = '0;
        info.ctb_x = CTB_X_W'(cx);
        info.ctb_y = CTB_Y_W'(cy);
        info.addr_rs = ctb_addr_t'(addr);
        info.addr_ts = ctb_addr_t'(addr);
        info.slice_addr_rs = ctb_addr_t'(slice_addr);
        push_ctu(info, ctb, mask);
      end
    end
    push_pic_end();
  endtask

  // drivers
  task automatic drive_dbk();
    while (dbk_queue.size() > 0) begin
      dbk_valid <= $urandom_range(99) >= stall_percent;
      dbk <= dbk_queue[0];
      @(posedge clk);
      if (dbk_valid && dbk_ready) void'(dbk_queue.pop_front());
    end
    dbk_valid <= 1'b0;
  endtask

  // rows below the watermark must be in memory already
  int last_rows;
  int done_seen;
  // the highest watermarks below the picture height seen before pic_done
  int early_sample_rows;
  int early_mf_rows;
  longint cycles;
  longint done_cycle;

  always @(posedge clk) begin
    if (rst_n && wm.active && int'(wm.sample_rows) != last_rows && int'(wm.sample_rows) <= height) begin
      for (int y = last_rows; y < int'(wm.sample_rows); y++) begin
        for (int x = 0; x < width; x += 7) begin
          if (read_sample(0, x, y) == -1) begin
            $error("watermark %0d passed row %0d before sample %0d was written", wm.sample_rows, y, x);
            errors++;
          end
          if (read_copy_sample(0, x, y) == -1 || read_copy_sample(1, x / 2, y / 2) == -1) begin
            $error("watermark %0d passed row %0d before sample %0d of the copy was written", wm.sample_rows, y, x);
            errors++;
          end
        end
      end
      last_rows = int'(wm.sample_rows);
    end
    if (rst_n && wm.active && done_seen == 0 && int'(wm.sample_rows) < height
        && int'(wm.sample_rows) > early_sample_rows) begin
      early_sample_rows = int'(wm.sample_rows);
    end
    if (rst_n && wm.active && done_seen == 0 && int'(wm.mf_rows) < height && int'(wm.mf_rows) > early_mf_rows) begin
      early_mf_rows = int'(wm.mf_rows);
    end
    if (rst_n) cycles++;
    if (rst_n && pic_done_valid) begin
      done_cycle = cycles;
      if (int'(pic_done) != job) begin
        $error("pic_done for job %0d, expected %0d", pic_done, job);
        errors++;
      end
      if (pic_pending.size() != 0 || mfw_pending.size() != 0) begin
        $error("pic_done before every write response");
        errors++;
      end
      done_seen++;
    end
  end

  task automatic compare();
    errors += compare_written(3000) + compare_mf();
  endtask

  initial begin
    int changed;
    string model_dir;
    int model_picture;
    if (!$value$plusargs("width=%d", width)) width = 200;
    if (!$value$plusargs("height=%d", height)) height = 120;
    if (!$value$plusargs("log2ctb=%d", log2_ctb)) log2_ctb = 6;
    if (!$value$plusargs("bd=%d", bd_luma)) bd_luma = 8;
    bd_chroma = bd_luma;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    p010 = bd_luma > 8;
    job = 5;
    size = 1 << log2_ctb;
    width_ctbs = (width + size - 1) / size;
    height_ctbs = (height + size - 1) / size;
    errors = 0;
    last_rows = 0;
    done_seen = 0;
    dbk_valid = 1'b0;
    idle_sao_ports();

    if ($test$plusargs("clip=")) begin
      run_model(model_dir);
      // one picture of a clip: the model's deblocked picture in, its SAO picture expected
      if (!$value$plusargs("pic=%d", model_picture)) model_picture = 0;
      load_model_picture(model_dir, model_picture);
      $display("model dumps %s, picture %0d", model_dir, model_picture);
      check_dumps();
    end else begin
      // a random picture with SAO off, for the write-out, the copy, the motion field and the write budget
      build();
      for (int c = 0; c < 3; c++) begin
        for (int y = 0; y < (c ? height / 2 : height); y++) begin
          for (int x = 0; x < (c ? width / 2 : width); x++) begin
            expected[c][y][x] = pic_in[c][y][x];
          end
        end
      end
    end
    changed = 0;
    for (int c = 0; c < 3; c++) begin
      for (int y = 0; y < (c ? height / 2 : height); y++) begin
        for (int x = 0; x < (c ? width / 2 : width); x++) begin
          if (expected[c][y][x] != pic_in[c][y][x]) changed++;
        end
      end
    end
    $display(
        "%0dx%0d CTB %0d, %0d-bit luma, %0d-bit chroma: the expected picture changes %0d samples",
        width, height, size, bd_luma, bd_chroma, changed);
    if (changed == 0 && model_dir.len() != 0) begin
      $error("the test picture has no SAO change");
      errors++;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      drive_dbk();
      drive_mf();
    join
    wait (done_seen == 1);
    repeat (20) @(posedge clk);
    if (last_rows != height && last_rows != 0) begin
      $error("the last watermark was %0d rows of %0d", last_rows, height);
      errors++;
    end
    // a picture of several CTB rows publishes at least its first CTB row before the picture's end
    $display("watermarks before the picture's end: %0d sample rows, %0d motion-field rows",
             early_sample_rows, early_mf_rows);
    $display("pic_done %0d cycles after reset", done_cycle);
    if (height > size && early_sample_rows < size - 6) begin
      $error("the sample watermark reached %0d rows before pic_done, expected at least %0d",
             early_sample_rows, size - 6);
      errors++;
    end
    if (height > size && early_mf_rows < size) begin
      $error("the motion-field watermark reached %0d rows before pic_done, expected at least %0d",
             early_mf_rows, size);
      errors++;
    end
    compare();
    // beats of both writes per 64x64 CTU, measured on the picture's area
    begin
      longint per_ctu_tenths;
      per_ctu_tenths = longint'(pic_beat_count) * 40960 / (longint'(width) * longint'(height));
      $display(
          "FIGURE write beats per 64x64 CTU: %0d.%0d (%0d beats, %0d-bit, budget %0d for 10 bits)",
          per_ctu_tenths / 10, per_ctu_tenths % 10, pic_beat_count, bd_luma, BEAT_BUDGET);
      if ($test$plusargs("budget") && per_ctu_tenths > 10 * BEAT_BUDGET) begin
        $error("write beats per CTU over the budget of %0d", BEAT_BUDGET);
        errors++;
      end
    end
    finish_test();
  end

  `include "sao_err_check.svh"
  `include "bench_end.svh"

endmodule
