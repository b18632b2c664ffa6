module tb_dbf_sao;
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_dbf_pkg::*;

  localparam int MAX_W = 1024;
  localparam int MAX_H = 512;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam longint LUMA_BASE = 40'h10_0000_0000 >> 4;
  localparam longint CHROMA_BASE = LUMA_BASE + 40'h10_0000;
  localparam longint MF_BASE = LUMA_BASE + 40'h20_0000;
  localparam longint REF_LUMA_BASE = LUMA_BASE + 40'h40_0000;
  localparam longint REF_CHROMA_BASE = LUMA_BASE + 40'h50_0000;
  localparam int PITCH = 2048;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic        recon_valid;
  logic        recon_ready;
  recon_rec_t  recon;
  logic        lf_valid;
  logic        lf_ready;
  lf_rec_t     lf;
  logic        edge_valid;
  logic        edge_ready;
  edge_rec_t   motion_edge;
  logic        dbk_valid;
  logic        dbk_ready;
  dbk_rec_t    dbk;
  logic        mf_valid;
  logic        mf_ready;
  mf_rec_t     mf;
  logic          pic_req_valid;
  logic          pic_req_ready;
  mem_wr_req_t   pic_req;
  logic          pic_data_valid;
  logic          pic_data_ready;
  mem_wr_data_t  pic_data;
  logic          pic_rsp_valid;
  mem_wr_rsp_t   pic_rsp;
  logic          mfw_req_valid;
  logic          mfw_req_ready;
  mem_wr_req_t   mfw_req;
  logic          mfw_data_valid;
  logic          mfw_data_ready;
  mem_wr_data_t  mfw_data;
  logic          mfw_rsp_valid;
  mem_wr_rsp_t   mfw_rsp;
  watermark_t    wm;
  logic          pic_done_valid;
  job_t          pic_done;
  logic [1:0]    err_valid;
  err_event_t [1:0] err;

  nv_dbf #(
    .NUM_STREAMS(16),
    .MAX_PIC_WIDTH(MAX_W),
    .MAX_PIC_HEIGHT(MAX_H),
    .MAX_BIT_DEPTH(10)
  ) u_dbf (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_recon_valid(recon_valid),
    .o_recon_ready(recon_ready),
    .i_recon(recon),
    .i_lf_valid(lf_valid),
    .o_lf_ready(lf_ready),
    .i_lf(lf),
    .i_motion_edge_valid(edge_valid),
    .o_motion_edge_ready(edge_ready),
    .i_motion_edge(motion_edge),
    .o_dbk_valid(dbk_valid),
    .i_dbk_ready(dbk_ready),
    .o_dbk(dbk),
    .o_err_valid(err_valid[0]),
    .o_err(err[0])
  );

  nv_sao #(
    .NUM_STREAMS(16),
    .MAX_PIC_WIDTH(MAX_W),
    .MAX_PIC_HEIGHT(MAX_H),
    .MAX_BIT_DEPTH(10)
  ) u_sao (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_dbk_valid(dbk_valid),
    .o_dbk_ready(dbk_ready),
    .i_dbk(dbk),
    .i_mf_valid(mf_valid),
    .o_mf_ready(mf_ready),
    .i_mf(mf),
    .o_pic_wr_req_valid(pic_req_valid),
    .i_pic_wr_req_ready(pic_req_ready),
    .o_pic_wr_req(pic_req),
    .o_pic_wr_data_valid(pic_data_valid),
    .i_pic_wr_data_ready(pic_data_ready),
    .o_pic_wr_data(pic_data),
    .i_pic_wr_rsp_valid(pic_rsp_valid),
    .i_pic_wr_rsp(pic_rsp),
    .o_mfw_wr_req_valid(mfw_req_valid),
    .i_mfw_wr_req_ready(mfw_req_ready),
    .o_mfw_wr_req(mfw_req),
    .o_mfw_wr_data_valid(mfw_data_valid),
    .i_mfw_wr_data_ready(mfw_data_ready),
    .o_mfw_wr_data(mfw_data),
    .i_mfw_wr_rsp_valid(mfw_rsp_valid),
    .i_mfw_wr_rsp(mfw_rsp),
    .o_wm(wm),
    .o_pic_done_valid(pic_done_valid),
    .o_pic_done(pic_done),
    .o_err_valid(err_valid[1]),
    .o_err(err[1])
  );

  mf_rec_t mf_queue[$];
  int done_seen;

  `include "bench_util.svh"
  `include "dbf_stimulus.svh"
  `include "sao_bench.svh"
  `include "model_dump.svh"
  `include "dbf_model.svh"

  // one intra motion-field entry per 16x16 block inside the picture
  task automatic build_mf();
    for (int cy = 0; cy < height_ctbs; cy++) begin
      for (int cx = 0; cx < width_ctbs; cx++) begin
        mf_rec_t rec;
        ctu_info_t info;
        info = '0;
        info.ctb_x = CTB_X_W'(cx);
        info.ctb_y = CTB_Y_W'(cy);
        rec = '0;
        rec.kind = K_CTU;
        rec.payload = MF_PAYLOAD_W'(info);
        mf_queue.push_back(rec);
        for (int entry = 0; entry < (size / 16) * (size / 16); entry++) begin
          if ((cx * size + (entry % (size / 16)) * 16) < width && (cy * size + (entry / (size / 16)) * 16) < height) begin
            rec = '0;
            rec.kind = K_DATA;
            mf_queue.push_back(rec);
          end
        end
        rec = '0;
        rec.kind = K_CTU_END;
        mf_queue.push_back(rec);
      end
    end
    begin
      mf_rec_t rec;
      rec = '0;
      rec.kind = K_PIC_END;
      mf_queue.push_back(rec);
    end
  endtask

  function automatic int expected_sample(int c, int x, int y);
    return dump_planes[c][y][x];
  endfunction

  always @(posedge clk) begin
    if (rst_n && pic_done_valid) done_seen++;
  end

  initial begin
    int mismatches;
    pic_param_t host;
    string model_dir;
    int model_picture;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    errors = 0;
    done_seen = 0;
    lf_valid = 1'b0;
    edge_valid = 1'b0;
    recon_valid = 1'b0;
    mf_valid = 1'b0;
    pic_req_ready = 1'b0;
    pic_data_ready = 1'b0;
    mfw_req_ready = 1'b0;
    mfw_data_ready = 1'b0;
    pic_rsp_valid = 1'b0;
    mfw_rsp_valid = 1'b0;
    pic_rsp = '0;
    mfw_rsp = '0;

    // one picture of a clip: the model's reconstructed picture and streams in, its SAO picture expected
    run_model(model_dir);
    if (!$value$plusargs("pic=%d", model_picture)) model_picture = 0;
    host = '0;
    host.job = job_t'(3);
    host.luma_base = addr_t'(LUMA_BASE);
    host.chroma_base = addr_t'(CHROMA_BASE);
    host.mf_base = addr_t'(MF_BASE);
    host.ref_luma_base = addr_t'(REF_LUMA_BASE);
    host.ref_chroma_base = addr_t'(REF_CHROMA_BASE);
    host.pitch = pitch_t'(PITCH);
    load_model_picture(model_dir, model_picture, host);
    p010 = bd_luma > 8 || bd_chroma > 8;
    width_ctbs = (width + size - 1) / size;
    height_ctbs = (height + size - 1) / size;
    build_mf();
    read_planes($sformatf("%s/sao_%04d.yuv", model_dir, model_picture), p010 ? 10 : 8, dump_planes);
    $display("model dumps %s, picture %0d: %0dx%0d CTB %0d, %0d-bit", model_dir, model_picture, width, height,
             size, bd_luma);
    if (errors != 0) begin
      $display("TEST FAILED: no dumps of the reference model");
      $finish;
    end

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
    mismatches = 0;
    for (int c = 0; c < 3; c++) begin
      for (int y = 0; y < (c ? height / 2 : height); y++) begin
        for (int x = 0; x < (c ? width / 2 : width); x++) begin
          automatic int seen = read_sample(c, x, y);
          automatic int expected = expected_sample(c, x, y);
          if (seen != expected) begin
            if (mismatches < 20) $error("plane %0d (%0d,%0d) = %0d, expected %0d", c, x, y, seen, expected);
            mismatches++;
          end
        end
      end
    end
    mismatches += compare_copy();
    errors += mismatches;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no pic_done after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
