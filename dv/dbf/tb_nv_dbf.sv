module tb_nv_dbf;
  import nv_pkg::*;
  import nv_dbf_pkg::*;

  import "DPI-C" function void ref_init(input int w, input int h, input int log2, input int bdl, input int bdc,
                                         input int cbo, input int cro);
  import "DPI-C" function void ref_set_luma(input int x, input int y, input int value);
  import "DPI-C" function void ref_set_chroma(input int c, input int x, input int y, input int value);
  import "DPI-C" function int ref_get_luma(input int x, input int y);
  import "DPI-C" function int ref_get_chroma(input int c, input int x, input int y);
  import "DPI-C" function void ref_set_block(input int x4, input int y4, input int qp, input int intra,
                                              input int keep, input int cbf, input int tu_left, input int tu_top,
                                              input int pu_left, input int pu_top, input int mv_left,
                                              input int mv_top);
  import "DPI-C" function void ref_set_ctb(input int cx, input int cy, input int filter_left, input int filter_top,
                                            input int disabled, input int concealed, input int beta_offset,
                                            input int tc_offset);
  import "DPI-C" function void ref_run();

  localparam int MAX_W = 512;
  localparam int MAX_H = 512;
  localparam int WATCHDOG_CYCLES = 2_000_000;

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
  logic        err_valid;
  err_event_t  err;

  nv_dbf #(
    .NUM_STREAMS(16),
    .MAX_PIC_WIDTH(MAX_W),
    .MAX_PIC_HEIGHT(MAX_H),
    .MAX_BIT_DEPTH(10)
  ) u_dut (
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
    .o_err_valid(err_valid),
    .o_err(err)
  );

  // test configuration
  int width;
  int height;
  int log2_ctb;
  int size;
  int bd_luma;
  int bd_chroma;
  int cb_offset;
  int cr_offset;
  int width_ctbs;
  int height_ctbs;
  int stall_percent;
  int errors;

  // picture under test
  int luma_in[MAX_H][MAX_W];
  int chroma_in[2][MAX_H/2][MAX_W/2];
  int luma_out[MAX_H][MAX_W];
  int chroma_out[2][MAX_H/2][MAX_W/2];
  int luma_hits[MAX_H][MAX_W];
  int chroma_hits[MAX_H/2][MAX_W/2];
  int qp_map[MAX_H/4][MAX_W/4];
  int qp_min;
  int contrast;
  int intra_map[MAX_H/4][MAX_W/4];
  int keep_map[MAX_H/4][MAX_W/4];
  int cbf_map[MAX_H/4][MAX_W/4];
  int tu_left[MAX_H/4][MAX_W/4];
  int tu_top[MAX_H/4][MAX_W/4];
  int pu_left[MAX_H/4][MAX_W/4];
  int pu_top[MAX_H/4][MAX_W/4];
  int mv_left[MAX_H/4][MAX_W/4];
  int mv_top[MAX_H/4][MAX_W/4];
  int cu_base[MAX_H/4][MAX_W/4];

  typedef struct {
    int filter_left;
    int filter_top;
    int disabled;
    int concealed;
    int beta_offset;
    int tc_offset;
    sao_param_t sao;
  } ctb_t;
  ctb_t ctbs[MAX_H/16][MAX_W/16];

  // lf records of each CTB, in order
  lf_rec_t lf_queue[$];
  edge_rec_t edge_queue[$];
  recon_rec_t recon_queue[$];

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int clip(int value, int low, int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  // ---------------------------------------------------------------------------
  // random coding tree of one CTB
  // ---------------------------------------------------------------------------

  task automatic add_tu(int cx0, int cy0, int x, int y, int log2);
    if (x >= width || y >= height) return;
    if (log2 > 5 || (log2 > 2 && $urandom_range(99) < 45)) begin
      int half = 1 << (log2 - 1);
      add_tu(cx0, cy0, x, y, log2 - 1);
      add_tu(cx0, cy0, x + half, y, log2 - 1);
      add_tu(cx0, cy0, x, y + half, log2 - 1);
      add_tu(cx0, cy0, x + half, y + half, log2 - 1);
    end else begin
      lf_tu_t tu;
      lf_rec_t rec;
      int cbf = $urandom_range(1);
      for (int j = y / 4; j < (y + (1 << log2)) / 4; j++) begin
        for (int i = x / 4; i < (x + (1 << log2)) / 4; i++) begin
          cbf_map[j][i] = cbf;
          if (i == x / 4) tu_left[j][i] = 1;
          if (j == y / 4) tu_top[j][i] = 1;
        end
      end
      tu = '0;
      tu.x = 6'(x - cx0);
      tu.y = 6'(y - cy0);
      tu.log2_size = 3'(log2);
      tu.cbf_luma = 1'(cbf);
      rec = '0;
      rec.kind = K_DATA;
      rec.beat_kind = LF_TU;
      rec.payload = LF_PAYLOAD_W'(tu);
      lf_queue.push_back(rec);
    end
  endtask

  task automatic add_cu(int cx0, int cy0, int x, int y, int log2);
    int cu_size = 1 << log2;
    if (x >= width || y >= height) return;
    if (log2 > 3 && (x + cu_size > width || y + cu_size > height || $urandom_range(99) < 55)) begin
      int half = cu_size / 2;
      add_cu(cx0, cy0, x, y, log2 - 1);
      add_cu(cx0, cy0, x + half, y, log2 - 1);
      add_cu(cx0, cy0, x, y + half, log2 - 1);
      add_cu(cx0, cy0, x + half, y + half, log2 - 1);
    end else begin
      lf_cu_t cu;
      lf_rec_t rec;
      int qp = rand_range(qp_min, 45);
      int intra = $urandom_range(2) == 0;
      int pcm = intra && $urandom_range(9) == 0;
      int bypass = $urandom_range(11) == 0;
      int base = rand_range(-contrast, contrast);
      int part = intra ? 0 : $urandom_range(3);
      for (int j = y / 4; j < (y + cu_size) / 4; j++) begin
        for (int i = x / 4; i < (x + cu_size) / 4; i++) begin
          qp_map[j][i] = qp;
          intra_map[j][i] = intra;
          keep_map[j][i] = bypass || pcm;
          cu_base[j][i] = base;
          mv_left[j][i] = $urandom_range(1);
          mv_top[j][i] = $urandom_range(1);
          if (i == x / 4) tu_left[j][i] = 1;
          if (j == y / 4) tu_top[j][i] = 1;
          // two prediction blocks: a horizontal or vertical split, halves or a quarter (asymmetric)
          if (part == 1 && log2 >= 4 && j * 4 == y + cu_size / 2) pu_top[j][i] = 1;
          if (part == 2 && log2 >= 4 && i * 4 == x + cu_size / 2) pu_left[j][i] = 1;
          if (part == 3 && log2 >= 5 && i * 4 == x + cu_size / 4) pu_left[j][i] = 1;
        end
      end
      cu = '0;
      cu.x = 6'(x - cx0);
      cu.y = 6'(y - cy0);
      cu.log2_size = 3'(log2);
      cu.qp_y = QP_W'(qp);
      cu.intra = 1'(intra && !pcm);
      cu.pcm = 1'(pcm);
      cu.transquant_bypass = 1'(bypass);
      rec = '0;
      rec.kind = K_DATA;
      rec.beat_kind = LF_CU;
      rec.payload = LF_PAYLOAD_W'(cu);
      lf_queue.push_back(rec);
      add_tu(cx0, cy0, x, y, log2);
    end
  endtask

  task automatic push_param_beats(input logic [PIC_PARAM_BEATS*PARAM_W-1:0] bits, int beats, rec_kind_e kind);
    for (int index = 0; index < beats; index++) begin
      lf_rec_t rec;
      param_beat_t beat;
      beat = '0;
      beat.index = PARAM_IDX_W'(index);
      beat.word = bits[PARAM_W * index +: PARAM_W];
      rec = '0;
      rec.kind = kind;
      rec.payload = LF_PAYLOAD_W'(beat);
      lf_queue.push_back(rec);
    end
  endtask

  task automatic build_picture();
    pic_param_t pic;
    pic = '0;
    pic.width = X_W'(width);
    pic.height = Y_W'(height);
    pic.width_ctbs = CTB_X_W'(width_ctbs);
    pic.height_ctbs = CTB_Y_W'(height_ctbs);
    pic.log2_ctb = 3'(log2_ctb);
    pic.bit_depth_luma = 4'(bd_luma);
    pic.bit_depth_chroma = 4'(bd_chroma);
    pic.pcm_loop_filter_disabled = 1'b1;
    pic.cb_qp_offset = 5'(cb_offset);
    pic.cr_qp_offset = 5'(cr_offset);
    push_param_beats((PIC_PARAM_BEATS*PARAM_W)'(pic), PIC_PARAM_BEATS, K_PIC);

    for (int cy = 0; cy < height_ctbs; cy++) begin
      for (int cx = 0; cx < width_ctbs; cx++) begin
        slice_param_t slice;
        ctu_info_t info;
        lf_rec_t rec;
        edge_rec_t edge_rec;
        ctb_t ctb;
        logic [127:0] v_pu;
        logic [127:0] v_mv;
        logic [127:0] h_pu;
        logic [127:0] h_mv;

        ctb.filter_left = cx > 0 && $urandom_range(7) != 0;
        ctb.filter_top = cy > 0 && $urandom_range(7) != 0;
        ctb.disabled = $urandom_range(15) == 0;
        ctb.concealed = $urandom_range(15) == 0;
        ctb.beta_offset = rand_range(-6, 6);
        ctb.tc_offset = rand_range(-6, 6);
        ctb.sao = sao_param_t'({$urandom, $urandom, $urandom, $urandom});
        ctbs[cy][cx] = ctb;

        slice = '0;
        slice.deblocking_disabled = 1'(ctb.disabled);
        slice.beta_offset_div2 = 4'(ctb.beta_offset);
        slice.tc_offset_div2 = 4'(ctb.tc_offset);
        slice.loop_filter_across_slices = 1'($urandom_range(1));
        for (int index = 0; index < SLICE_PARAM_BEATS; index++) begin
          param_beat_t beat;
          beat = '0;
          beat.index = PARAM_IDX_W'(index);
          beat.word = ((SLICE_PARAM_BEATS*PARAM_W)'(slice) >> (PARAM_W * index));
          rec = '0;
          rec.kind = K_SLICE;
          rec.payload = LF_PAYLOAD_W'(beat);
          lf_queue.push_back(rec);
        end

        info = '0;
        info.ctb_x = CTB_X_W'(cx);
        info.ctb_y = CTB_Y_W'(cy);
        info.addr_rs = ctb_addr_t'(cy * width_ctbs + cx);
        info.addr_ts = info.addr_rs;
        info.slice_addr_rs = info.addr_rs;
        info.concealed = 1'(ctb.concealed);
        info.filter_left = 1'(ctb.filter_left);
        info.filter_top = 1'(ctb.filter_top);
        rec = '0;
        rec.kind = K_CTU;
        rec.payload = LF_PAYLOAD_W'(info);
        lf_queue.push_back(rec);
        rec = '0;
        rec.kind = K_DATA;
        rec.beat_kind = LF_SAO;
        rec.payload = LF_PAYLOAD_W'(ctb.sao);
        lf_queue.push_back(rec);
        add_cu(cx * size, cy * size, cx * size, cy * size, log2_ctb);
        rec = '0;
        rec.kind = K_CTU_END;
        lf_queue.push_back(rec);

        // motion edges of the CTB's 8x8 grid
        v_pu = '0;
        v_mv = '0;
        h_pu = '0;
        h_mv = '0;
        for (int line = 0; line < size / 8; line++) begin
          for (int segment = 0; segment < size / 4; segment++) begin
            int x4 = (cx * size + 8 * line) / 4;
            int y4 = (cy * size + 4 * segment) / 4;
            int hx4 = (cx * size + 4 * segment) / 4;
            int hy4 = (cy * size + 8 * line) / 4;
            if (x4 < width / 4 && y4 < height / 4) begin
              v_pu[16 * line + segment] = 1'(pu_left[y4][x4]);
              v_mv[16 * line + segment] = 1'(mv_left[y4][x4]);
            end
            if (hx4 < width / 4 && hy4 < height / 4) begin
              h_pu[16 * line + segment] = 1'(pu_top[hy4][hx4]);
              h_mv[16 * line + segment] = 1'(mv_top[hy4][hx4]);
            end
          end
        end
        edge_rec = '0;
        edge_rec.kind = K_CTU;
        edge_rec.payload = EDGE_PAYLOAD_W'(info);
        edge_queue.push_back(edge_rec);
        for (int beat = 0; beat < 4; beat++) begin
          edge_rec = '0;
          edge_rec.kind = K_DATA;
          edge_rec.beat_kind = edge_beat_e'(beat);
          edge_rec.payload = EDGE_PAYLOAD_W'(beat == 0 ? v_pu : beat == 1 ? v_mv : beat == 2 ? h_pu : h_mv);
          edge_queue.push_back(edge_rec);
        end
        edge_rec = '0;
        edge_rec.kind = K_CTU_END;
        edge_queue.push_back(edge_rec);

      end
    end
    begin
      lf_rec_t rec;
      edge_rec_t edge_rec;
      rec = '0;
      rec.kind = K_PIC_END;
      lf_queue.push_back(rec);
      edge_rec = '0;
      edge_rec.kind = K_PIC_END;
      edge_queue.push_back(edge_rec);
    end
  endtask

  task automatic build_recon();
    for (int cy = 0; cy < height_ctbs; cy++) begin
      for (int cx = 0; cx < width_ctbs; cx++) begin
        ctu_info_t info;
        recon_rec_t recon_rec;
        info = '0;
        info.ctb_x = CTB_X_W'(cx);
        info.ctb_y = CTB_Y_W'(cy);
        info.addr_rs = ctb_addr_t'(cy * width_ctbs + cx);
        // reconstructed CTB: luma rows, then interleaved CbCr rows
        recon_rec = '0;
        recon_rec.kind = K_CTU;
        recon_rec.payload = SAMPLE_PAYLOAD_W'(info);
        recon_queue.push_back(recon_rec);
        for (int y = 0; y < size; y++) begin
          for (int beat = 0; beat < size / 8; beat++) begin
            sample_t [7:0] samples;
            for (int k = 0; k < 8; k++) begin
              int px = cx * size + 8 * beat + k;
              int py = cy * size + y;
              samples[k] = px < width && py < height ? sample_t'(luma_in[py][px]) : sample_t'($urandom);
            end
            recon_rec = '0;
            recon_rec.kind = K_DATA;
            recon_rec.payload = SAMPLE_PAYLOAD_W'(samples);
            recon_queue.push_back(recon_rec);
          end
        end
        for (int y = 0; y < size / 2; y++) begin
          for (int beat = 0; beat < size / 8; beat++) begin
            sample_t [7:0] samples;
            for (int k = 0; k < 4; k++) begin
              int px = (cx * size) / 2 + 4 * beat + k;
              int py = (cy * size) / 2 + y;
              for (int c = 0; c < 2; c++) begin
                samples[2 * k + c] = px < width / 2 && py < height / 2 ? sample_t'(chroma_in[c][py][px])
                                                                         : sample_t'($urandom);
              end
            end
            recon_rec = '0;
            recon_rec.kind = K_DATA;
            recon_rec.payload = SAMPLE_PAYLOAD_W'(samples);
            recon_queue.push_back(recon_rec);
          end
        end
        recon_rec = '0;
        recon_rec.kind = K_CTU_END;
        recon_queue.push_back(recon_rec);
      end
    end
    begin
      recon_rec_t recon_rec;
      recon_rec = '0;
      recon_rec.kind = K_PIC_END;
      recon_queue.push_back(recon_rec);
    end
  endtask

  // samples: each CU a flat level with a little noise, so that many edges are filtered
  task automatic fill_samples();
    int mid_luma = 1 << (bd_luma - 1);
    int mid_chroma = 1 << (bd_chroma - 1);
    int scale_luma = 1 << (bd_luma - 8);
    int scale_chroma = 1 << (bd_chroma - 8);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        luma_in[y][x] = clip(mid_luma + (cu_base[y/4][x/4] + rand_range(-2, 2)) * scale_luma,
                             0, (1 << bd_luma) - 1);
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int y = 0; y < height / 2; y++) begin
        for (int x = 0; x < width / 2; x++) begin
          chroma_in[c][y][x] = clip(mid_chroma + (cu_base[y/2][x/2] / 2 + rand_range(-1, 1)) * scale_chroma,
                                    0, (1 << bd_chroma) - 1);
        end
      end
    end
  endtask

  task automatic run_reference();
    ref_init(width, height, log2_ctb, bd_luma, bd_chroma, cb_offset, cr_offset);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        ref_set_luma(x, y, luma_in[y][x]);
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int y = 0; y < height / 2; y++) begin
        for (int x = 0; x < width / 2; x++) begin
          ref_set_chroma(c, x, y, chroma_in[c][y][x]);
        end
      end
    end
    for (int j = 0; j < height / 4; j++) begin
      for (int i = 0; i < width / 4; i++) begin
        ref_set_block(i, j, qp_map[j][i], intra_map[j][i], keep_map[j][i], cbf_map[j][i], tu_left[j][i],
                      tu_top[j][i], pu_left[j][i], pu_top[j][i], mv_left[j][i], mv_top[j][i]);
      end
    end
    for (int cy = 0; cy < height_ctbs; cy++) begin
      for (int cx = 0; cx < width_ctbs; cx++) begin
        ref_set_ctb(cx, cy, ctbs[cy][cx].filter_left, ctbs[cy][cx].filter_top, ctbs[cy][cx].disabled,
                    ctbs[cy][cx].concealed, ctbs[cy][cx].beta_offset, ctbs[cy][cx].tc_offset);
      end
    end
    ref_run();
  endtask

  // ---------------------------------------------------------------------------
  // stream drivers and the dbk monitor
  // ---------------------------------------------------------------------------

  task automatic drive_lf();
    while (lf_queue.size() > 0) begin
      lf_valid <= $urandom_range(99) >= stall_percent;
      lf <= lf_queue[0];
      @(posedge clk);
      if (lf_valid && lf_ready) void'(lf_queue.pop_front());
    end
    lf_valid <= 1'b0;
  endtask

  task automatic drive_edge();
    while (edge_queue.size() > 0) begin
      edge_valid <= $urandom_range(99) >= stall_percent;
      motion_edge <= edge_queue[0];
      @(posedge clk);
      if (edge_valid && edge_ready) void'(edge_queue.pop_front());
    end
    edge_valid <= 1'b0;
  endtask

  task automatic drive_recon();
    while (recon_queue.size() > 0) begin
      recon_valid <= $urandom_range(99) >= stall_percent;
      recon <= recon_queue[0];
      @(posedge clk);
      if (recon_valid && recon_ready) void'(recon_queue.pop_front());
    end
    recon_valid <= 1'b0;
  endtask

  int pic_beats;
  int ctus_seen;
  bit pic_ended;
  int current_ctb_x;
  int current_ctb_y;

  always @(posedge clk) begin
    if (rst_n) begin
      dbk_ready <= $urandom_range(99) >= stall_percent;
      if (dbk_valid && dbk_ready) begin
        case (dbk.kind)
          K_PIC: pic_beats++;
          K_PIC_END: pic_ended = 1'b1;
          K_CTU: begin
            ctu_info_t info;
            info = ctu_info_t'(dbk.payload[CTU_INFO_W-1:0]);
            if (int'(info.addr_rs) != ctus_seen) begin
              $error("CTU %0d out of order, expected %0d", info.addr_rs, ctus_seen);
              errors++;
            end
            current_ctb_x = int'(info.ctb_x);
            current_ctb_y = int'(info.ctb_y);
            ctus_seen++;
          end
          K_DATA: begin
            if (dbk.beat_kind == DBK_SAMPLES) begin
              dbk_samples_t beat;
              beat = dbk_samples_t'(dbk.payload[$bits(dbk_samples_t)-1:0]);
              for (int k = 0; k < int'(beat.count); k++) begin
                if (!beat.chroma) begin
                  luma_out[beat.y][int'(beat.x) + k] = int'(beat.sample[k]);
                  luma_hits[beat.y][int'(beat.x) + k]++;
                end else begin
                  chroma_out[k % 2][beat.y][int'(beat.x) + k / 2] = int'(beat.sample[k]);
                  if (k % 2 == 0) chroma_hits[beat.y][int'(beat.x) + k / 2]++;
                end
              end
            end else if (dbk.beat_kind == DBK_CTB) begin
              dbk_ctb_t ctb;
              ctb = dbk_ctb_t'(dbk.payload[$bits(dbk_ctb_t)-1:0]);
              if (ctb.sao != (ctbs[current_ctb_y][current_ctb_x].concealed ? '0 : ctbs[current_ctb_y][current_ctb_x].sao)) begin
                $error("CTB %0d,%0d SAO parameters differ", current_ctb_x, current_ctb_y);
                errors++;
              end
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  task automatic compare();
    int mismatches = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        if (luma_hits[y][x] != 1) begin
          if (mismatches < 20) $error("luma (%0d,%0d) written %0d times", x, y, luma_hits[y][x]);
          mismatches++;
        end else if (luma_out[y][x] != ref_get_luma(x, y)) begin
          if (mismatches < 2000) $error("luma (%0d,%0d) = %0d, expected %0d (input %0d)", x, y, luma_out[y][x],
                                      ref_get_luma(x, y), luma_in[y][x]);
          mismatches++;
        end
      end
    end
    for (int c = 0; c < 2; c++) begin
      for (int y = 0; y < height / 2; y++) begin
        for (int x = 0; x < width / 2; x++) begin
          if (chroma_hits[y][x] != 1) begin
            if (mismatches < 20 && c == 0) $error("chroma (%0d,%0d) written %0d times", x, y, chroma_hits[y][x]);
            if (c == 0) mismatches++;
          end else if (chroma_out[c][y][x] != ref_get_chroma(c, x, y)) begin
            if (mismatches < 20) $error("chroma %0d (%0d,%0d) = %0d, expected %0d (input %0d)", c, x, y,
                                        chroma_out[c][y][x], ref_get_chroma(c, x, y), chroma_in[c][y][x]);
            mismatches++;
          end
        end
      end
    end
    errors += mismatches;
  endtask

  initial begin
    int changed;
    if (!$value$plusargs("width=%d", width)) width = 200;
    if (!$value$plusargs("height=%d", height)) height = 120;
    if (!$value$plusargs("log2ctb=%d", log2_ctb)) log2_ctb = 6;
    if (!$value$plusargs("bd=%d", bd_luma)) bd_luma = 8;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    // QpY goes down to -QpBdOffsetY in 10-bit streams
    if (!$value$plusargs("qp_min=%d", qp_min)) qp_min = 15;
    // level steps between CUs, in 8-bit units
    if (!$value$plusargs("contrast=%d", contrast)) contrast = 24;
    bd_chroma = bd_luma;
    cb_offset = rand_range(-6, 6);
    cr_offset = rand_range(-6, 6);
    size = 1 << log2_ctb;
    width_ctbs = (width + size - 1) / size;
    height_ctbs = (height + size - 1) / size;
    errors = 0;
    lf_valid = 1'b0;
    edge_valid = 1'b0;
    recon_valid = 1'b0;
    dbk_ready = 1'b0;

    build_picture();
    fill_samples();
    build_recon();
    run_reference();

    changed = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        if (ref_get_luma(x, y) != luma_in[y][x]) changed++;
      end
    end
    $display("%0dx%0d CTB %0d, %0d-bit: the reference changes %0d luma samples", width, height, size, bd_luma,
             changed);
    if (changed == 0) begin
      $error("the test picture has no filtered edge");
      errors++;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      drive_lf();
      drive_edge();
      drive_recon();
    join
    wait (pic_ended);
    repeat (10) @(posedge clk);
    if (pic_beats != PIC_PARAM_BEATS) begin
      $error("%0d picture beats forwarded, expected %0d", pic_beats, PIC_PARAM_BEATS);
      errors++;
    end
    if (ctus_seen != width_ctbs * height_ctbs) begin
      $error("%0d CTUs written out, expected %0d", ctus_seen, width_ctbs * height_ctbs);
      errors++;
    end
    compare();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no picture end after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
