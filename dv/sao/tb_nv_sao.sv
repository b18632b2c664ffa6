module tb_nv_sao;
  import nv_pkg::*;
  import nv_axi_pkg::*;
  import nv_dbf_pkg::*;

  import "DPI-C" function void sao_init(input int w, input int h, input int log2, input int bdl, input int bdc,
                                         input int tiles);
  import "DPI-C" function void sao_set_sample(input int c, input int x, input int y, input int value);
  import "DPI-C" function int sao_get_sample(input int c, input int x, input int y);
  import "DPI-C" function void sao_set_ctb(input int cx, input int cy, input int c, input int type_idx,
                                            input int band, input int eo_class, input int o0, input int o1,
                                            input int o2, input int o3);
  import "DPI-C" function void sao_set_ctb_info(input int cx, input int cy, input int keep_low, input int keep_high,
                                                 input int slice, input int addr_ts, input int across_slices,
                                                 input int tile);
  import "DPI-C" function void sao_run();

  localparam int MAX_W = 2048;
  localparam int MAX_H = 512;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam longint LUMA_BASE = 40'h10_0000_0000 >> 4;
  localparam longint CHROMA_BASE = LUMA_BASE + 40'h10_0000;
  localparam longint MF_BASE = LUMA_BASE + 40'h20_0000;
  localparam longint REF_LUMA_BASE = LUMA_BASE + 40'h40_0000;
  localparam longint REF_CHROMA_BASE = LUMA_BASE + 40'h50_0000;
  localparam int PITCH = 2048;
  // write beats of the output and the reference copy for a 10-bit 64x64 CTU
  localparam int BEAT_BUDGET = 768;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic          dbk_valid;
  logic          dbk_ready;
  dbk_rec_t      dbk;
  logic          mf_valid;
  logic          mf_ready;
  mf_rec_t       mf;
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
  logic          err_valid;
  err_event_t    err;

  nv_sao #(
    .NUM_STREAMS(16),
    .MAX_PIC_WIDTH(MAX_W),
    .MAX_PIC_HEIGHT(MAX_H),
    .MAX_BIT_DEPTH(10)
  ) u_dut (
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
    .o_err_valid(err_valid),
    .o_err(err)
  );

  int width;
  int height;
  int log2_ctb;
  int size;
  int bd;
  int p010;
  int width_ctbs;
  int height_ctbs;
  int stall_percent;
  int errors;
  int job;

  int pic_in[3][MAX_H][MAX_W];
  byte memory[longint];

  dbk_rec_t dbk_queue[$];
  mf_rec_t mf_queue[$];
  mf_entry_t mf_sent[longint];

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  task automatic push_samples(int chroma, int x_start, int x_end, int y_start, int y_end);
    for (int y = y_start; y < y_end; y++) begin
      for (int x = x_start; x < x_end; x += chroma ? 4 : 8) begin
        dbk_rec_t rec;
        nv_dbf_pkg::dbk_samples_t beat;
        int count;
        beat = '0;
        beat.chroma = 1'(chroma);
        beat.x = X_W'(x);
        beat.y = Y_W'(y);
        count = chroma ? (x_end - x > 4 ? 4 : x_end - x) : (x_end - x > 8 ? 8 : x_end - x);
        beat.count = 4'(chroma ? 2 * count : count);
        for (int k = 0; k < count; k++) begin
          if (chroma) begin
            beat.sample[2 * k] = sample_t'(pic_in[1][y][x + k]);
            beat.sample[2 * k + 1] = sample_t'(pic_in[2][y][x + k]);
          end else begin
            beat.sample[k] = sample_t'(pic_in[0][y][x + k]);
          end
        end
        rec = '0;
        rec.kind = K_DATA;
        rec.beat_kind = 2'(DBK_SAMPLES);
        rec.payload = DBK_PAYLOAD_W'(beat);
        dbk_queue.push_back(rec);
      end
    end
  endtask

  task automatic build();
    pic_param_t pic;
    int slice_addr;
    int across;
    pic = '0;
    pic.job = job_t'(job);
    pic.luma_base = addr_t'(LUMA_BASE);
    pic.chroma_base = addr_t'(CHROMA_BASE);
    pic.mf_base = addr_t'(MF_BASE);
    pic.pitch = pitch_t'(PITCH);
    pic.ref_luma_base = addr_t'(REF_LUMA_BASE);
    pic.ref_chroma_base = addr_t'(REF_CHROMA_BASE);
    pic.p010 = 1'(p010);
    pic.width = X_W'(width);
    pic.height = Y_W'(height);
    pic.width_ctbs = CTB_X_W'(width_ctbs);
    pic.height_ctbs = CTB_Y_W'(height_ctbs);
    pic.log2_ctb = 3'(log2_ctb);
    pic.bit_depth_luma = 4'(bd);
    pic.bit_depth_chroma = 4'(bd);
    for (int index = 0; index < PIC_PARAM_BEATS; index++) begin
      dbk_rec_t rec;
      param_beat_t beat;
      beat = '0;
      beat.index = PARAM_IDX_W'(index);
      beat.word = ((PIC_PARAM_BEATS * PARAM_W)'(pic) >> (PARAM_W * index));
      rec = '0;
      rec.kind = K_PIC;
      rec.payload = DBK_PAYLOAD_W'(beat);
      dbk_queue.push_back(rec);
    end

    // deblocked picture: smooth areas with noise, so that band and edge offsets both apply
    for (int c = 0; c < 3; c++) begin
      for (int y = 0; y < (c ? height / 2 : height); y++) begin
        for (int x = 0; x < (c ? width / 2 : width); x++) begin
          int value;
          value = ((x * 3 + y * 5) % 200 + rand_range(-3, 3)) << (bd - 8);
          pic_in[c][y][x] = value < 0 ? 0 : (value > (1 << bd) - 1 ? (1 << bd) - 1 : value);
          sao_set_sample(c, x, y, pic_in[c][y][x]);
        end
      end
    end

    slice_addr = 0;
    across = 1;
    for (int cy = 0; cy < height_ctbs; cy++) begin
      for (int cx = 0; cx < width_ctbs; cx++) begin
        int addr = cy * width_ctbs + cx;
        ctu_info_t info;
        dbk_rec_t rec;
        nv_dbf_pkg::dbk_ctb_t ctb;
        nv_dbf_pkg::dbk_mask_t mask;
        mf_rec_t mf_rec;
        int x0 = cx * size;
        int y0 = cy * size;
        int first_col = cx == 0;
        int first_row = cy == 0;
        int last_col = cx == width_ctbs - 1;
        int last_row = cy == height_ctbs - 1;

        if (addr > 0 && $urandom_range(5) == 0) begin
          slice_addr = addr;
          across = $urandom_range(1);
        end
        ctb = '0;
        ctb.slice_addr_rs = ctb_addr_t'(slice_addr);
        ctb.lf_across_slices = 1'(across);
        ctb.tile_idx = '0;
        for (int c = 0; c < 3; c++) begin
          sao_comp_t comp;
          comp.type_idx = 2'($urandom_range(2));
          comp.band_position = 5'($urandom_range(31));
          comp.eo_class = 2'($urandom_range(3));
          comp.offset_0 = 6'(rand_range(-7, 7));
          comp.offset_1 = 6'(rand_range(-7, 7));
          comp.offset_2 = 6'(rand_range(-7, 7));
          comp.offset_3 = 6'(rand_range(-7, 7));
          if (c == 0) ctb.sao.luma = comp;
          else if (c == 1) ctb.sao.cb = comp;
          else ctb.sao.cr = comp;
        end
        // chroma components share the type and edge class
        ctb.sao.cr.type_idx = ctb.sao.cb.type_idx;
        ctb.sao.cr.eo_class = ctb.sao.cb.eo_class;
        for (int c = 0; c < 3; c++) begin
          sao_comp_t comp;
          comp = c == 0 ? ctb.sao.luma : (c == 1 ? ctb.sao.cb : ctb.sao.cr);
          sao_set_ctb(cx, cy, c, int'(comp.type_idx), int'(comp.band_position), int'(comp.eo_class),
                      int'(comp.offset_0), int'(comp.offset_1), int'(comp.offset_2), int'(comp.offset_3));
        end
        mask.keep = $urandom_range(7) == 0 ? {$urandom, $urandom} : 64'd0;
        sao_set_ctb_info(cx, cy, int'(mask.keep[31:0]), int'(mask.keep[63:32]), slice_addr, addr, across, 0);

        info = '0;
        info.ctb_x = CTB_X_W'(cx);
        info.ctb_y = CTB_Y_W'(cy);
        info.addr_rs = ctb_addr_t'(addr);
        info.addr_ts = ctb_addr_t'(addr);
        info.slice_addr_rs = ctb_addr_t'(slice_addr);
        rec = '0;
        rec.kind = K_CTU;
        rec.payload = DBK_PAYLOAD_W'(info);
        dbk_queue.push_back(rec);
        rec = '0;
        rec.kind = K_DATA;
        rec.beat_kind = 2'(DBK_CTB);
        rec.payload = DBK_PAYLOAD_W'(ctb);
        dbk_queue.push_back(rec);
        rec = '0;
        rec.kind = K_DATA;
        rec.beat_kind = 2'(DBK_MASK);
        rec.payload = DBK_PAYLOAD_W'(mask);
        dbk_queue.push_back(rec);
        // the deblocked area of this CTB, shifted by 4 luma and 2 chroma samples
        push_samples(0, first_col ? 0 : x0 - 4, last_col ? width : x0 + size - 4,
                     first_row ? 0 : y0 - 4, last_row ? height : y0 + size - 4);
        push_samples(1, first_col ? 0 : x0 / 2 - 2, last_col ? width / 2 : (x0 + size) / 2 - 2,
                     first_row ? 0 : y0 / 2 - 2, last_row ? height / 2 : (y0 + size) / 2 - 2);
        rec = '0;
        rec.kind = K_CTU_END;
        dbk_queue.push_back(rec);

        mf_rec = '0;
        mf_rec.kind = K_CTU;
        mf_rec.payload = MF_PAYLOAD_W'(info);
        mf_queue.push_back(mf_rec);
        for (int entry = 0; entry < (size / 16) * (size / 16); entry++) begin
          mf_entry_t value;
          int x16 = x0 / 16 + entry % (size / 16);
          int y16 = y0 / 16 + entry / (size / 16);
          value = mf_entry_t'({$urandom, $urandom, $urandom});
          // the mf stream carries only the blocks inside the picture
          if (x16 * 16 < width && y16 * 16 < height) begin
            mf_sent[longint'(MF_BASE) + longint'(y16) * ((width + 63) / 64) * 64 + longint'(x16) * 16] = value;
            mf_rec = '0;
            mf_rec.kind = K_DATA;
            mf_rec.payload = MF_PAYLOAD_W'(value);
            mf_queue.push_back(mf_rec);
          end
        end
        mf_rec = '0;
        mf_rec.kind = K_CTU_END;
        mf_queue.push_back(mf_rec);
      end
    end
    begin
      dbk_rec_t rec;
      mf_rec_t mf_rec;
      rec = '0;
      rec.kind = K_PIC_END;
      dbk_queue.push_back(rec);
      mf_rec = '0;
      mf_rec.kind = K_PIC_END;
      mf_queue.push_back(mf_rec);
    end
  endtask

  // ---------------------------------------------------------------------------
  // drivers and the write memory
  // ---------------------------------------------------------------------------

  task automatic drive_dbk();
    while (dbk_queue.size() > 0) begin
      dbk_valid <= $urandom_range(99) >= stall_percent;
      dbk <= dbk_queue[0];
      @(posedge clk);
      if (dbk_valid && dbk_ready) void'(dbk_queue.pop_front());
    end
    dbk_valid <= 1'b0;
  endtask

  task automatic drive_mf();
    while (mf_queue.size() > 0) begin
      mf_valid <= $urandom_range(99) >= stall_percent;
      mf <= mf_queue[0];
      @(posedge clk);
      if (mf_valid && mf_ready) void'(mf_queue.pop_front());
    end
    mf_valid <= 1'b0;
  endtask

  // one write port: requests and beats in order, a response some cycles after a burst's last beat
  mem_wr_req_t pic_reqs[$];
  mem_wr_req_t mfw_reqs[$];
  int pic_beat_index;
  int mfw_beat_index;
  int pic_pending[$];
  int mfw_pending[$];
  int pic_bursts;
  int mfw_bursts;
  int pic_beat_count;

  // beats may come before their request; they wait here
  mem_wr_data_t pic_beats[$];
  mem_wr_data_t mfw_beats[$];

  task automatic write_beat(ref mem_wr_req_t reqs[$], ref int beat_index, input mem_wr_data_t data,
                            ref int pending[$], ref int bursts);
    mem_wr_req_t req;
    longint address;
    req = reqs[0];
    address = longint'(req.addr) + 32 * beat_index;
    if (req.addr[4:0] != 5'd0) begin
      $error("write request not 32-byte aligned: %h", req.addr);
      errors++;
    end
    if ((longint'(req.addr) >> 12) != ((longint'(req.addr) + 32 * (int'(req.len) + 1) - 1) >> 12)) begin
      $error("write burst crosses 4 KB: %h len %0d", req.addr, req.len);
      errors++;
    end
    for (int k = 0; k < 32; k++) begin
      if (data.strb[k]) memory[address + k] = data.data[8 * k +: 8];
    end
    if (data.last != (beat_index == int'(req.len))) begin
      $error("WLAST %0d on beat %0d of a %0d-beat burst", data.last, beat_index, int'(req.len) + 1);
      errors++;
    end
    if (beat_index == int'(req.len)) begin
      void'(reqs.pop_front());
      beat_index = 0;
      pending.push_back(rand_range(2, 40));
      bursts++;
    end else begin
      beat_index++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      pic_req_ready <= $urandom_range(99) >= stall_percent;
      pic_data_ready <= $urandom_range(99) >= stall_percent;
      mfw_req_ready <= $urandom_range(99) >= stall_percent;
      mfw_data_ready <= $urandom_range(99) >= stall_percent;
      if (pic_req_valid && pic_req_ready) pic_reqs.push_back(pic_req);
      if (mfw_req_valid && mfw_req_ready) mfw_reqs.push_back(mfw_req);
      if (pic_data_valid && pic_data_ready) begin
        pic_beats.push_back(pic_data);
        pic_beat_count++;
      end
      if (mfw_data_valid && mfw_data_ready) mfw_beats.push_back(mfw_data);
      while (pic_beats.size() > 0 && pic_reqs.size() > 0) begin
        write_beat(pic_reqs, pic_beat_index, pic_beats.pop_front(), pic_pending, pic_bursts);
      end
      while (mfw_beats.size() > 0 && mfw_reqs.size() > 0) begin
        write_beat(mfw_reqs, mfw_beat_index, mfw_beats.pop_front(), mfw_pending, mfw_bursts);
      end
      pic_rsp_valid <= 1'b0;
      mfw_rsp_valid <= 1'b0;
      if (pic_pending.size() > 0) begin
        if (pic_pending[0] == 0) begin
          void'(pic_pending.pop_front());
          pic_rsp_valid <= 1'b1;
        end else begin
          pic_pending[0]--;
        end
      end
      if (mfw_pending.size() > 0) begin
        if (mfw_pending[0] == 0) begin
          void'(mfw_pending.pop_front());
          mfw_rsp_valid <= 1'b1;
        end else begin
          mfw_pending[0]--;
        end
      end
    end
  end

  // rows below the watermark must be in memory already
  int last_rows;
  int done_seen;

  function automatic int read_sample(int c, int x, int y);
    longint base = c == 0 ? LUMA_BASE : CHROMA_BASE;
    longint address;
    int value;
    if (c == 0) address = base + longint'(y) * PITCH + (p010 ? 2 * x : x);
    else address = base + longint'(y) * PITCH + (p010 ? 4 * x + 2 * (c - 1) : 2 * x + (c - 1));
    if (p010) begin
      if (!memory.exists(address) || !memory.exists(address + 1)) return -1;
      value = (int'(memory[address + 1]) & 255) * 256 + (int'(memory[address]) & 255);
      return value >> (16 - bd);
    end
    if (!memory.exists(address)) return -1;
    return int'(memory[address]) & 255;
  endfunction

  // byte b of row y of a plane in the tiled reference copy
  function automatic longint copy_address(longint base, int b, int y);
    return base + longint'(8 * PITCH) * (y / 8) + 256 * (b / 32) + 32 * (y % 8) + b % 32;
  endfunction

  function automatic int read_copy_sample(int c, int x, int y);
    longint base = c == 0 ? REF_LUMA_BASE : REF_CHROMA_BASE;
    int b;
    longint address;
    int value;
    if (c == 0) b = p010 ? 2 * x : x;
    else b = p010 ? 4 * x + 2 * (c - 1) : 2 * x + (c - 1);
    address = copy_address(base, b, y);
    if (p010) begin
      if (!memory.exists(address) || !memory.exists(copy_address(base, b + 1, y))) return -1;
      value = (int'(memory[copy_address(base, b + 1, y)]) & 255) * 256 + (int'(memory[address]) & 255);
      return value >> (16 - bd);
    end
    if (!memory.exists(address)) return -1;
    return int'(memory[address]) & 255;
  endfunction

  always @(posedge clk) begin
    if (rst_n && wm.active && int'(wm.sample_rows) != last_rows && int'(wm.sample_rows) <= height) begin
      for (int y = last_rows; y < int'(wm.sample_rows); y++) begin
        for (int x = 0; x < width; x += 7) begin
          if (read_sample(0, x, y) < 0) begin
            $error("watermark %0d passed row %0d before sample %0d was written", wm.sample_rows, y, x);
            errors++;
          end
          if (read_copy_sample(0, x, y) < 0 || read_copy_sample(1, x / 2, y / 2) < 0) begin
            $error("watermark %0d passed row %0d before sample %0d of the copy was written", wm.sample_rows, y, x);
            errors++;
          end
        end
      end
      last_rows = int'(wm.sample_rows);
    end
    if (rst_n && pic_done_valid) begin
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

  // the reference copy, tile by tile: every sample of the picture, and no byte outside it
  function automatic int compare_copy();
    int mismatches = 0;
    int bytes_per_sample = p010 ? 2 : 1;
    for (int plane = 0; plane < 2; plane++) begin
      int rows = plane ? height / 2 : height;
      int row_bytes = width * bytes_per_sample;
      for (int ty = 0; ty < (rows + 7) / 8; ty++) begin
        for (int tx = 0; tx < (row_bytes + 31) / 32; tx++) begin
          int tile_errors = 0;
          for (int y = 8 * ty; y < 8 * ty + 8 && y < rows; y++) begin
            for (int x = 32 * tx / bytes_per_sample; x < (32 * tx + 32) / bytes_per_sample && x < width; x++) begin
              int c = plane == 0 ? 0 : 1 + x % 2;
              int sx = plane == 0 ? x : x / 2;
              int seen = read_copy_sample(c, sx, y);
              int expected = sao_get_sample(c, sx, y);
              if (seen != expected) tile_errors++;
            end
          end
          if (tile_errors != 0) begin
            if (mismatches < 40) $error("copy plane %0d tile (%0d,%0d): %0d samples differ", plane, tx, ty, tile_errors);
            mismatches += tile_errors;
          end
        end
      end
    end
    foreach (memory[address]) begin
      longint offset;
      int plane;
      int y;
      int b;
      if (address < REF_LUMA_BASE || address >= REF_CHROMA_BASE + 40'h10_0000) continue;
      plane = address >= REF_CHROMA_BASE;
      offset = address - (plane ? REF_CHROMA_BASE : REF_LUMA_BASE);
      y = 8 * int'(offset / (8 * PITCH)) + int'(offset % 256) / 32;
      b = 32 * int'((offset % (8 * PITCH)) / 256) + int'(offset % 32);
      if (y >= (plane ? height / 2 : height) || b >= width * bytes_per_sample) begin
        if (mismatches < 40) $error("copy plane %0d: byte %0d of row %0d lies outside the picture", plane, b, y);
        mismatches++;
      end
    end
    return mismatches;
  endfunction

  task automatic compare();
    int mismatches = 0;
    for (int c = 0; c < 3; c++) begin
      for (int y = 0; y < (c ? height / 2 : height); y++) begin
        for (int x = 0; x < (c ? width / 2 : width); x++) begin
          int seen = read_sample(c, x, y);
          int expected = sao_get_sample(c, x, y);
          if (seen != expected) begin
            if (mismatches < 3000) $error("plane %0d (%0d,%0d) = %0d, expected %0d (input %0d)", c, x, y, seen,
                                        expected, pic_in[c][y][x]);
            mismatches++;
          end
        end
      end
    end
    mismatches += compare_copy();
    foreach (mf_sent[address]) begin
      logic [127:0] value;
      for (int k = 0; k < 16; k++) begin
        value[8 * k +: 8] = memory.exists(address + k) ? memory[address + k] : 8'hxx;
      end
      if (value !== 128'(mf_sent[address])) begin
        if (mismatches < 40) $error("motion field at %h differs", address);
        mismatches++;
      end
    end
    errors += mismatches;
  endtask

  initial begin
    int changed;
    if (!$value$plusargs("width=%d", width)) width = 200;
    if (!$value$plusargs("height=%d", height)) height = 120;
    if (!$value$plusargs("log2ctb=%d", log2_ctb)) log2_ctb = 6;
    if (!$value$plusargs("bd=%d", bd)) bd = 8;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    p010 = bd > 8;
    job = 5;
    size = 1 << log2_ctb;
    width_ctbs = (width + size - 1) / size;
    height_ctbs = (height + size - 1) / size;
    errors = 0;
    last_rows = 0;
    done_seen = 0;
    dbk_valid = 1'b0;
    mf_valid = 1'b0;
    pic_req_ready = 1'b0;
    pic_data_ready = 1'b0;
    mfw_req_ready = 1'b0;
    mfw_data_ready = 1'b0;
    pic_rsp_valid = 1'b0;
    mfw_rsp_valid = 1'b0;
    pic_rsp = '0;
    mfw_rsp = '0;

    sao_init(width, height, log2_ctb, bd, bd, 1);
    build();
    sao_run();
    changed = 0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        if (sao_get_sample(0, x, y) != pic_in[0][y][x]) changed++;
      end
    end
    $display("%0dx%0d CTB %0d, %0d-bit: the reference changes %0d luma samples", width, height, size, bd, changed);
    if (changed == 0) begin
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
    compare();
    // beats of both writes per 64x64 CTU, measured on the picture's area
    begin
      longint per_ctu_tenths;
      per_ctu_tenths = longint'(pic_beat_count) * 40960 / (longint'(width) * longint'(height));
      $display("FIGURE write beats per 64x64 CTU: %0d.%0d (%0d beats, %0d-bit, budget %0d for 10 bits)",
               per_ctu_tenths / 10, per_ctu_tenths % 10, pic_beat_count, bd, BEAT_BUDGET);
      if ($test$plusargs("budget") && per_ctu_tenths > 10 * BEAT_BUDGET) begin
        $error("write beats per CTU over the budget of %0d", BEAT_BUDGET);
        errors++;
      end
    end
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
