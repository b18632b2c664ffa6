module tb_dbf_sao;
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_dbf_pkg::*;
  import tb_model_pkg::param_beats;

  localparam int MAX_W = 1024;
  localparam int MAX_H = 512;
  localparam int WATCHDOG_CYCLES = 4_000_000;

  `include "bench_util.svh"

  `include "dbf_dut.svh"
  `include "sao_dut.svh"

  int done_seen;

  `include "dbf_stimulus.svh"
  `include "sao_bench.svh"
  `include "model_dump.svh"
  `include "dbf_model.svh"

  // one random motion-field entry per 16x16 block inside the picture
  task automatic build_mf();
    for (int cy = 0; cy < height_ctbs; cy++) begin
      for (int cx = 0; cx < width_ctbs; cx++) begin
        ctu_info_t info;
        info = '0;
        info.ctb_x = CTB_X_W'(cx);
        info.ctb_y = CTB_Y_W'(cy);
        push_mf_ctu(info, 1'b1);
      end
    end
    push_mf_pic_end();
  endtask

  function automatic int expected_sample(int c, int x, int y);
    return dump_planes[c][y][x];
  endfunction

  function automatic string sample_note(int c, int x, int y);
    return "";
  endfunction

  always @(posedge clk) begin
    if (rst_n && pic_done_valid) done_seen++;
  end

  initial begin
    string model_dir;
    int model_picture;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    errors = 0;
    done_seen = 0;
    idle_inputs();
    idle_sao_ports();

    // one picture of a clip: the model's reconstructed picture and streams in, its SAO picture expected
    run_model(model_dir);
    if (!$value$plusargs("pic=%d", model_picture)) model_picture = 0;
    load_model_picture(model_dir, model_picture, host_picture(3));
    p010 = bd_luma > 8 || bd_chroma > 8;
    width_ctbs = (width + size - 1) / size;
    height_ctbs = (height + size - 1) / size;
    build_mf();
    read_planes($sformatf("%s/sao_%04d.yuv", model_dir, model_picture), p010 ? 10 : 8, dump_planes);
    $display("model dumps %s, picture %0d: %0dx%0d CTB %0d, %0d-bit", model_dir, model_picture,
             width, height, size, bd_luma);
    check_dumps();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      drive_lf();
      drive_edge();
      drive_recon();
      drive_mf();
    join
    wait (done_seen == 1);
    repeat (20) @(posedge clk);
    errors += compare_written(20);
    if (mf_sent.size() != ((width + 15) / 16) * ((height + 15) / 16)) begin
      $error("%0d motion-field entries sent for a %0dx%0d picture", mf_sent.size(), width, height);
      errors++;
    end
    errors += compare_mf();
    finish_test();
  end

  `include "dbf_err_check.svh"
  `include "sao_err_check.svh"
  `include "bench_end.svh"

endmodule
