module tb_nv_inter;

  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam int unsigned WATCHDOG = 4_000_000;
  localparam int unsigned MAX_PICS = 12;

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
  pic_release_t released;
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
    .o_release(released),
    .o_err_valid(err_valid),
    .o_err(err)
  );

  string  test;
  string  work;
  int     errors;
  longint cycles;

  // reference pictures: samples, and their tiled copy in memory
  typedef struct {
    int     width;
    int     height;
    int     bit_depth;
    int     pitch;
    longint luma_base;
    longint chroma_base;
    int     pic_id;
    logic   grey;
  } ref_pic_info_t;

  ref_pic_info_t refs [MAX_PICS];
  int            samples [MAX_PICS][3][];
  byte unsigned  mem [longint];

  function automatic longint tile_addr(input longint base, input int pitch, input int row, input int byte_pos);
    return base + longint'(8 * pitch) * longint'(row / 8) + longint'(256 * (byte_pos / 32)) + longint'(32 * (row % 8))
           + longint'(byte_pos % 32);
  endfunction

  // a picture's samples: smooth gradients with noise, bands of extreme values, or (style 2) the 8x8 pattern that
  // follows the signs of the half-sample luma taps, where predSamples of a 10-bit picture reach 33,247
  function automatic void make_picture(input int k, input int width, input int height, input int bit_depth,
                                       input int pic_id, input int style);
    int maxv;
    maxv = (1 << bit_depth) - 1;
    refs[k].width       = width;
    refs[k].height      = height;
    refs[k].bit_depth   = bit_depth;
    refs[k].pitch       = (width * (bit_depth > 8 ? 2 : 1) + 63) / 64 * 64;
    refs[k].luma_base   = 64'h10_0000_0000 + longint'(k) * 64'h100_0000;
    refs[k].chroma_base = refs[k].luma_base + (longint'(8 * refs[k].pitch) * longint'((height + 7) / 8) + 255) / 256 * 256;
    refs[k].pic_id      = pic_id;
    refs[k].grey        = 1'b0;
    for (int c = 0; c < 3; c++) begin
      int w;
      int h;
      w = c == 0 ? width : width / 2;
      h = c == 0 ? height : height / 2;
      samples[k][c] = new[w * h];
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          int v;
          bit sign [8] = '{0, 1, 0, 1, 1, 0, 1, 0};
          if (style == 2) begin
            v = sign[x % 8] == sign[y % 8] ? maxv : 0;
          end else if (style == 1 && ((x / 3 + y / 5) % 4 == 0)) begin
            v = ((x + y) % 2 == 0) ? maxv : 0;
          end else if (style == 1 && ((x / 7 + y / 3) % 5 == 1)) begin
            v = ((x / 2 + y) % 2 == 0) ? maxv : maxv - 3;
          end else begin
            v = (x * (3 + c) + y * (5 - c) + k * 37) % (maxv + 1);
            v = v + int'($urandom_range(16)) - 8;
            v = v < 0 ? 0 : v > maxv ? maxv : v;
          end
          samples[k][c][y * w + x] = v;
        end
      end
    end
  endfunction

  function automatic void store_picture(input int k);
    int wide;
    wide = refs[k].bit_depth > 8 ? 1 : 0;
    for (int c = 0; c < 3; c++) begin
      int w;
      int h;
      w = c == 0 ? refs[k].width : refs[k].width / 2;
      h = c == 0 ? refs[k].height : refs[k].height / 2;
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          int     v;
          int     b;
          longint base;
          v    = samples[k][c][y * w + x];
          b    = c == 0 ? x : 2 * x + c - 1;
          base = c == 0 ? refs[k].luma_base : refs[k].chroma_base;
          if (wide != 0) begin
            mem[tile_addr(base, refs[k].pitch, y, 2 * b)]     = 8'(v << 6);
            mem[tile_addr(base, refs[k].pitch, y, 2 * b + 1)] = 8'(v >> 2);
          end else begin
            mem[tile_addr(base, refs[k].pitch, y, b)] = 8'(v);
          end
        end
      end
    end
  endfunction

  // model input: pictures, then the PUs in the order they are sent
  int model_fd;

  function automatic void model_picture(input int id, input int k, input int zero_tile_x, input int zero_tile_y);
    int bytes;
    bytes = refs[k].bit_depth > 8 ? 2 : 1;
    if (refs[k].grey) begin
      $fdisplay(model_fd, "grey %0d %0d %0d %0d %0d", id, refs[k].width, refs[k].height, refs[k].bit_depth,
                refs[k].bit_depth);
      return;
    end
    $fdisplay(model_fd, "pic %0d %0d %0d %0d %0d", id, refs[k].width, refs[k].height, refs[k].bit_depth,
              refs[k].bit_depth);
    for (int c = 0; c < 3; c++) begin
      int w;
      int h;
      w = c == 0 ? refs[k].width : refs[k].width / 2;
      h = c == 0 ? refs[k].height : refs[k].height / 2;
      for (int y = 0; y < h; y++) begin
        string line;
        line = "";
        for (int x = 0; x < w; x++) begin
          int v;
          v = samples[k][c][y * w + x];
          // the luma tile that answers with an error reads as zeros
          if (c == 0 && (x * bytes) / 32 == zero_tile_x && y / 8 == zero_tile_y) begin
            v = 0;
          end
          line = {line, $sformatf(" %0x", v)};
        end
        $fdisplay(model_fd, "%s", line);
      end
    end
  endfunction

  // what the test sends: pictures of PUs
  typedef struct {
    int     ctb_x;
    int     ctb_y;
    mv_pu_t pu;
    int     model_ref [2];
    int     weighted;
    int     luma_denom;
    int     chroma_denom;
    weight_t weight [2];
    logic   check;
  } pu_t;

  typedef struct {
    int      job;
    int      width;
    int      height;
    int      bit_depth;
    int      slot_ref [4];
    int      slots;
    int      in_flight_slot;
    logic [DPB_SIZE-1:0] release_valid;
    int      release_id [DPB_SIZE];
    int      weighted;
    weight_t weight [2];
    int      luma_denom;
    int      chroma_denom;
    int      first_pu;
    int      pus;
    logic    after_previous;
    int      abort_after;
  } job_t_tb;

  job_t_tb jobs [$];
  pu_t     pus [$];
  int      expected [$][$];

  function automatic void model_pu(input pu_t p);
    int x;
    int y;
    x = (p.ctb_x << 6) + int'(p.pu.x);
    y = (p.ctb_y << 6) + int'(p.pu.y);
    $fwrite(model_fd, "pu %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", x, y, p.pu.w, p.pu.h,
            p.pu.pred_l0, p.pu.pred_l1, p.model_ref[0], p.model_ref[1], int'(p.pu.mv_l0.x), int'(p.pu.mv_l0.y),
            int'(p.pu.mv_l1.x), int'(p.pu.mv_l1.y), p.weighted, p.luma_denom, p.chroma_denom);
    for (int l = 0; l < 2; l++) begin
      $fwrite(model_fd, " %0d %0d %0d %0d %0d %0d", int'(p.weight[l].luma_weight), int'(p.weight[l].luma_offset),
              int'(p.weight[l].cb_weight), int'(p.weight[l].cb_offset), int'(p.weight[l].cr_weight),
              int'(p.weight[l].cr_offset));
    end
    $fdisplay(model_fd, "");
  endfunction

  task automatic run_model();
    int    fd;
    string kind;
    $fclose(model_fd);
    // the test runs in the build folder's inter folder, and the model is built beside it
    if ($system("flock ../.model.lock make -s -C ../.. model BUILD=$(cd .. && pwd) > /dev/null") != 0) begin
      $error("the reference model does not build");
      errors++;
      return;
    end
    if ($system($sformatf("../model/nv_model --predict %s/predict_in.txt %s/predict_out.txt", work, work)) != 0) begin
      $error("the reference model failed on %s/predict_in.txt", work);
      errors++;
      return;
    end
    fd = $fopen({work, "/predict_out.txt"}, "r");
    if (fd == 0) begin
      $error("no model output");
      errors++;
      return;
    end
    foreach (pus[i]) begin
      int n;
      int values[$];
      n = int'(pus[i].pu.w) * int'(pus[i].pu.h) * 3 / 2;
      if ($fscanf(fd, "%s", kind) != 1 || kind != "ipred") begin
        $error("model output ends at PU %0d", i);
        errors++;
        break;
      end
      for (int k = 0; k < n; k++) begin
        int v;
        void'($fscanf(fd, "%h", v));
        values.push_back(v);
      end
      expected.push_back(values);
    end
    $fclose(fd);
  endtask

  // memory: per-ID queues, random latency, IDs served in random order with beats interleaved
  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    longint due;
  } mem_req_t;

  mem_req_t id_q [8][$];
  longint   error_addr;
  int       error_reads;
  int       reads;
  int       backpressure;
  int       wm_step;
  longint   wm_switch;
  int       wm_next_job;
  int       flight_job;

  always_ff @(posedge i_clk) begin
    req_ready   <= i_rst_n && ($urandom_range(99) >= backpressure);
    ipred_ready <= i_rst_n && ($urandom_range(99) >= backpressure);
  end

  function automatic logic tile_known(input longint addr, output int k, output int plane, output int row);
    for (int i = 0; i < MAX_PICS; i++) begin
      for (int p = 0; p < 2; p++) begin
        longint base;
        longint size;
        base = p == 0 ? refs[i].luma_base : refs[i].chroma_base;
        size = longint'(8 * refs[i].pitch) * longint'(p == 0 ? (refs[i].height + 7) / 8 : (refs[i].height / 2 + 7) / 8);
        if (refs[i].width != 0 && addr >= base && addr < base + size) begin
          k     = i;
          plane = p;
          row   = int'((addr - base) / longint'(8 * refs[i].pitch)) * 8;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int id = 0; id < 8; id++) begin
        id_q[id].delete();
      end
    end else if (req_valid && req_ready) begin
      mem_req_t r;
      int       k;
      int       plane;
      int       row;
      reads++;
      if (req.len != 4'd7 || req.addr[7:0] != '0) begin
        $error("read of %0d beats at %h is not one aligned tile", req.len + 1, req.addr);
        errors++;
      end
      if (!tile_known(longint'(req.addr), k, plane, row)) begin
        $error("read at %h outside every reference plane", req.addr);
        errors++;
      end else if (wm.active && k == 0 && jobs.size() != 0 && (test == "watermark" || wm_switch != 0)) begin
        // every row of the tile, in luma rows, must be below the watermark when the read is issued
        int last_luma;
        last_luma = plane == 0 ? row + 7 : 2 * (row + 7) + 1;
        if (int'(wm.job) != flight_job && wm.job != req.job) begin
          $error("tile at %h of the picture in flight read while the watermark names job %0d", req.addr, wm.job);
          errors++;
        end else if (int'(wm.job) == flight_job && last_luma >= int'(wm.sample_rows)) begin
          $error("tile at %h has luma row %0d, at or above the watermark %0d", req.addr, last_luma, wm.sample_rows);
          errors++;
        end
      end
      if (longint'(req.addr) == error_addr) begin
        error_reads++;
      end
      r.addr  = longint'(req.addr);
      r.beats = int'(req.len) + 1;
      r.sent  = 0;
      r.due   = cycles + longint'($urandom_range(400, 50));
      id_q[req.sub_id].push_back(r);
    end
  end

  always @(posedge i_clk) begin
    int due_ids[$];
    due_ids.delete();
    data_valid <= 1'b0;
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
        beat.error  = id_q[id][0].addr == error_addr;
        for (int b = 0; b < 32; b++) begin
          longint a;
          a = id_q[id][0].addr + longint'(32 * id_q[id][0].sent + b);
          beat.data[8*b +: 8] = mem.exists(a) ? mem[a] : 8'($urandom);
        end
        id_q[id][0].sent++;
        beat.last = id_q[id][0].sent == id_q[id][0].beats;
        if (beat.last) begin
          void'(id_q[id].pop_front());
        end
        data_valid <= 1'b1;
        data       <= beat;
      end
    end
  end

  // a climbing watermark on picture 0 while it is in flight, after another job's watermark in the wm_ tests
  always @(posedge i_clk) begin
    if (wm_switch != 0 && cycles == wm_switch) begin
      wm.job <= job_t'(wm_next_job);
      if (wm_next_job == flight_job) begin
        wm.sample_rows <= '0;
        wm_step        <= 4;
      end
    end else if (wm.active && wm_step != 0 && cycles % 64 == 0) begin
      if (int'(wm.sample_rows) + wm_step >= refs[0].height) begin
        wm.sample_rows <= '1;
      end else begin
        wm.sample_rows <= wm.sample_rows + (Y_W + 1)'(wm_step);
      end
    end
  end

  // output check: framing records and PU headers in the order sent, then each PU's samples
  rec_kind_e kind_q [$];
  int        ctb_q [$];
  int  checked;
  int  out_pu;
  int  beat_index;
  int  pic_ends;
  int  bus_events;
  int  bus_jobs [$];
  int  releases [$];
  logic in_pu;
  logic checking;

  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > longint'(WATCHDOG)) begin
      $error("watchdog: %0d of %0d PUs checked", checked, pus.size());
      $display("TEST FAILED");
      $finish;
    end
    if (i_rst_n && err_valid) begin
      if (err.err_class != ERR_BUS) begin
        $error("error event of class %0d", err.err_class);
        errors++;
      end
      bus_events++;
      bus_jobs.push_back(int'(err.job));
    end
    if (i_rst_n && released.valid) begin
      releases.push_back(int'(released.pic_id));
    end
    if (i_rst_n && checking && ipred_valid && ipred_ready && (ipred.kind != K_DATA || ipred.beat_kind == IPRED_PU))
    begin
      if (kind_q.size() == 0) begin
        $error("record of kind %0d beyond those sent", ipred.kind);
        errors++;
      end else begin
        rec_kind_e want;
        want = kind_q.pop_front();
        if (ipred.kind != want) begin
          $error("record of kind %0d where %0d was sent", ipred.kind, want);
          errors++;
        end else if (want == K_CTU) begin
          ctu_info_t info;
          int        ctb;
          info = ctu_info_t'(ipred.payload[CTU_INFO_W-1:0]);
          ctb  = ctb_q.pop_front();
          if (int'(info.ctb_x) != ctb % 256 || int'(info.ctb_y) != ctb / 256) begin
            $error("CTU record of CTB %0d,%0d where %0d,%0d was sent", info.ctb_x, info.ctb_y, ctb % 256, ctb / 256);
            errors++;
          end
        end
      end
    end
    if (i_rst_n && checking && ipred_valid && ipred_ready) begin
      if (ipred.kind == K_PIC_END) begin
        pic_ends++;
      end else if (ipred.kind == K_DATA && ipred.beat_kind == IPRED_PU) begin
        ipred_pu_t head;
        head = ipred_pu_t'(ipred.payload[$bits(ipred_pu_t)-1:0]);
        if (in_pu || out_pu >= pus.size()) begin
          $error("unexpected PU header");
          errors++;
        end else if (head.x != pus[out_pu].pu.x || head.y != pus[out_pu].pu.y || head.w != pus[out_pu].pu.w
                     || head.h != pus[out_pu].pu.h) begin
          $error("PU %0d header %0d,%0d %0dx%0d, expected %0d,%0d %0dx%0d", out_pu, head.x, head.y, head.w, head.h,
                 pus[out_pu].pu.x, pus[out_pu].pu.y, pus[out_pu].pu.w, pus[out_pu].pu.h);
          errors++;
        end
        in_pu      = 1'b1;
        beat_index = 0;
      end else if (ipred.kind == K_DATA && in_pu) begin
        int w;
        int h;
        int strips;
        int luma_beats;
        w          = int'(pus[out_pu].pu.w);
        h          = int'(pus[out_pu].pu.h);
        strips     = (w + 7) / 8;
        luma_beats = h * strips;
        for (int i = 0; i < 8; i++) begin
          int got;
          int want;
          int row;
          int col;
          got = int'(ipred.payload[SAMPLE_W*i +: SAMPLE_W]);
          if (beat_index < luma_beats) begin
            row  = beat_index / strips;
            col  = (beat_index % strips) * 8 + i;
            want = col < w ? expected[out_pu][row * w + col] : got;
          end else begin
            row  = (beat_index - luma_beats) / strips;
            col  = (beat_index - luma_beats) % strips * 4 + i / 2;
            want = col < w / 2 ? expected[out_pu][w * h + row * w + 2 * col + i % 2] : got;
          end
          if (pus[out_pu].check && got != want) begin
            if (errors < 20) begin
              $error("PU %0d %s (%0d,%0d)%s: got %0d, expected %0d", out_pu, beat_index < luma_beats ? "luma" : "chroma",
                     col, row, beat_index < luma_beats ? "" : (i % 2 == 0 ? " Cb" : " Cr"), got, want);
            end
            errors++;
          end
        end
        beat_index++;
        if (beat_index == luma_beats + h / 2 * strips) begin
          in_pu = 1'b0;
          out_pu++;
          checked++;
        end
      end
    end
  end

  // stimulus
  // the tasks set send_valid and one process drives mv_valid from it, because Verilator commits the
  // nonblocking assignments of a variable in the order of their statements, not in the order they ran, so
  // the clear at the end of one record undid the set of the next one
  logic send_valid;

  always @(send_valid) mv_valid <= send_valid;

  task automatic send(input rec_kind_e kind, input logic [MV_PAYLOAD_W-1:0] payload);
    mv.kind    <= kind;
    mv.payload <= payload;
    send_valid = 1'b1;
    @(posedge i_clk);
    while (!mv_ready) begin
      @(posedge i_clk);
    end
    send_valid = 1'b0;
  endtask

  task automatic send_param(input rec_kind_e kind, input aux_kind_e aux, input int index, input logic [63:0] word);
    param_beat_t beat;
    beat.aux   = aux;
    beat.index = PARAM_IDX_W'(index);
    beat.word  = word;
    send(kind, MV_PAYLOAD_W'(beat));
  endtask

  task automatic send_job(input int j);
    logic [PIC_PARAM_BEATS*64-1:0]   pic_bits;
    logic [SLICE_PARAM_BEATS*64-1:0] slice_bits;
    pic_param_t   pic;
    slice_param_t slice;
    int           ctb_x;
    int           ctb_y;
    pic = '0;
    pic.job              = 4'(jobs[j].job);
    pic.width            = X_W'(jobs[j].width);
    pic.height           = Y_W'(jobs[j].height);
    pic.log2_ctb         = 3'd6;
    pic.bit_depth_luma   = 4'(jobs[j].bit_depth);
    pic.bit_depth_chroma = 4'(jobs[j].bit_depth);
    pic.p010             = jobs[j].bit_depth > 8;
    pic.weighted_pred    = jobs[j].weighted != 0;
    pic.weighted_bipred  = jobs[j].weighted != 0;
    pic.release_valid    = jobs[j].release_valid;
    for (int r = 0; r < DPB_SIZE; r++) begin
      pic.release_id[r] = pic_id_t'(jobs[j].release_id[r]);
    end
    for (int s = 0; s < jobs[j].slots; s++) begin
      int k;
      k = jobs[j].slot_ref[s];
      pic.refs[s].valid           = 1'b1;
      pic.refs[s].pic_id          = pic_id_t'(refs[k].pic_id);
      pic.refs[s].pitch           = PITCH_W'(refs[k].pitch);
      pic.refs[s].ref_luma_base   = addr_t'(refs[k].luma_base);
      pic.refs[s].ref_chroma_base = addr_t'(refs[k].chroma_base);
      pic.refs[s].in_flight       = s == jobs[j].in_flight_slot;
      pic.refs[s].job             = s == jobs[j].in_flight_slot ? job_t'(flight_job) : '0;
    end
    slice = '0;
    slice.slice_type               = SLICE_B;
    slice.luma_log2_weight_denom   = 3'(jobs[j].luma_denom);
    slice.chroma_log2_weight_denom = 3'(jobs[j].chroma_denom);
    slice.weights_present          = jobs[j].weighted != 0;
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
    if (jobs[j].weighted != 0) begin
      for (int l = 0; l < 2; l++) begin
        for (int s = 0; s < jobs[j].slots; s++) begin
          send_param(K_AUX, AUX_WEIGHT, 16 * l + s, 64'(jobs[j].weight[l]));
        end
      end
    end
    ctb_x = -1;
    ctb_y = -1;
    for (int i = jobs[j].first_pu; i < jobs[j].first_pu + jobs[j].pus; i++) begin
      if (pus[i].ctb_x != ctb_x || pus[i].ctb_y != ctb_y) begin
        ctu_info_t info;
        if (ctb_x >= 0) begin
          kind_q.push_back(K_CTU_END);
          send(K_CTU_END, '0);
        end
        ctb_x = pus[i].ctb_x;
        ctb_y = pus[i].ctb_y;
        info = '0;
        info.job   = 4'(jobs[j].job);
        info.ctb_x = CTB_X_W'(ctb_x);
        info.ctb_y = CTB_Y_W'(ctb_y);
        kind_q.push_back(K_CTU);
        ctb_q.push_back(ctb_x + 256 * ctb_y);
        send(K_CTU, MV_PAYLOAD_W'(info));
      end
      kind_q.push_back(K_DATA);
      send(K_DATA, MV_PAYLOAD_W'(pus[i].pu));
      // an aborted CTU ends with the abort record instead of its end record
      if (i - jobs[j].first_pu == jobs[j].abort_after) begin
        kind_q.push_back(K_ABORT);
        send(K_ABORT, '0);
        ctb_x = -1;
        ctb_y = -1;
      end
    end
    if (ctb_x >= 0) begin
      kind_q.push_back(K_CTU_END);
      send(K_CTU_END, '0);
    end
    kind_q.push_back(K_PIC_END);
    send(K_PIC_END, '0);
  endtask

  // building a job
  function automatic int new_job(input int width, input int height, input int bit_depth, input int slots[$]);
    job_t_tb jb;
    jb = '{default: 0};
    jb.job            = (jobs.size() % 15) + 1;
    jb.width          = width;
    jb.height         = height;
    jb.bit_depth      = bit_depth;
    jb.slots          = slots.size();
    jb.in_flight_slot = -1;
    jb.release_valid  = '0;
    jb.after_previous = 1'b0;
    jb.abort_after    = -1;
    jb.luma_denom     = 0;
    jb.chroma_denom   = 0;
    jb.first_pu       = pus.size();
    jb.weight[0]      = '0;
    jb.weight[1]      = '0;
    foreach (slots[s]) begin
      jb.slot_ref[s] = slots[s];
    end
    jobs.push_back(jb);
    return jobs.size() - 1;
  endfunction

  function automatic void add_pu(input int j, input int x, input int y, input int w, input int h, input int pred_l0,
                                 input int pred_l1, input int slot0, input int slot1, input int mv0x, input int mv0y,
                                 input int mv1x, input int mv1y);
    pu_t p;
    p.ctb_x         = x >> 6;
    p.ctb_y         = y >> 6;
    p.pu            = '0;
    p.pu.x          = 6'(x & 63);
    p.pu.y          = 6'(y & 63);
    p.pu.w          = 7'(w);
    p.pu.h          = 7'(h);
    p.pu.pred_l0    = pred_l0 != 0;
    p.pu.pred_l1    = pred_l1 != 0;
    p.pu.ref_l0     = '{grey: refs[jobs[j].slot_ref[slot0]].grey, slot: SLOT_W'(slot0)};
    p.pu.ref_l1     = '{grey: refs[jobs[j].slot_ref[slot1]].grey, slot: SLOT_W'(slot1)};
    p.pu.ref_idx_l0 = REF_IDX_W'(slot0);
    p.pu.ref_idx_l1 = REF_IDX_W'(slot1);
    p.pu.mv_l0      = '{x: MV_W'(mv0x), y: MV_W'(mv0y)};
    p.pu.mv_l1      = '{x: MV_W'(mv1x), y: MV_W'(mv1y)};
    p.pu.last_in_cu = 1'b1;
    p.model_ref[0]  = 100 * j + slot0;
    p.model_ref[1]  = 100 * j + slot1;
    p.weighted      = jobs[j].weighted;
    p.luma_denom    = jobs[j].luma_denom;
    p.chroma_denom  = jobs[j].chroma_denom;
    p.weight        = jobs[j].weight;
    p.check         = 1'b1;
    pus.push_back(p);
    jobs[j].pus++;
  endfunction

  // model pictures of every job's slots, and its PUs
  function automatic void model_jobs(input int zero_tile_x, input int zero_tile_y);
    foreach (jobs[j]) begin
      for (int s = 0; s < jobs[j].slots; s++) begin
        model_picture(100 * j + s, jobs[j].slot_ref[s], zero_tile_x, zero_tile_y);
      end
      for (int i = jobs[j].first_pu; i < jobs[j].first_pu + jobs[j].pus; i++) begin
        model_pu(pus[i]);
      end
    end
  endfunction

  // PU shapes of HEVC at the positions a 64x64 CTB allows
  function automatic void random_shape(output int w, output int h);
    int shapes [24][2] = '{'{64, 64}, '{64, 32}, '{32, 64}, '{64, 16}, '{64, 48}, '{16, 64}, '{48, 64}, '{32, 32},
                           '{32, 16}, '{16, 32}, '{32, 8}, '{32, 24}, '{8, 32}, '{24, 32}, '{16, 16}, '{16, 8},
                           '{8, 16}, '{16, 4}, '{16, 12}, '{4, 16}, '{12, 16}, '{8, 8}, '{8, 4}, '{4, 8}};
    int s;
    s = $urandom_range(23);
    w = shapes[s][0];
    h = shapes[s][1];
  endfunction

  function automatic void random_pus(input int j, input int count, input int mv_range, input int slots,
                                     input logic bi_same);
    for (int n = 0; n < count; n++) begin
      int w;
      int h;
      int x;
      int y;
      int kind;
      int s0;
      int s1;
      random_shape(w, h);
      x    = (($urandom_range(jobs[j].width - w)) / w) * w;
      y    = (($urandom_range(jobs[j].height - h)) / h) * h;
      // a PU stays inside one CTB
      x    = (x & ~63) + ((x & 63) + w > 64 ? 64 - w : (x & 63));
      y    = (y & ~63) + ((y & 63) + h > 64 ? 64 - h : (y & 63));
      kind = $urandom_range(2);
      s0   = $urandom_range(slots - 1);
      s1   = bi_same ? s0 : $urandom_range(slots - 1);
      // 8x4 and 4x8 PUs are never bi-predicted
      if (w + h == 12 && kind == 2) begin
        kind = 0;
      end
      add_pu(j, x, y, w, h, kind != 1, kind != 0, s0, s1, $urandom_range(2 * mv_range) - mv_range,
             $urandom_range(2 * mv_range) - mv_range, $urandom_range(2 * mv_range) - mv_range,
             $urandom_range(2 * mv_range) - mv_range);
    end
  endfunction

  function automatic weight_t random_weight(input int luma_denom, input int chroma_denom);
    weight_t w;
    w.luma_weight = 9'((1 << luma_denom) + $urandom_range(255) - 128);
    w.luma_offset = 11'($urandom_range(255) - 128);
    w.cb_weight   = 9'((1 << chroma_denom) + $urandom_range(255) - 128);
    w.cb_offset   = 12'($urandom_range(255) - 128);
    w.cr_weight   = 9'((1 << chroma_denom) + $urandom_range(255) - 128);
    w.cr_offset   = 12'($urandom_range(255) - 128);
    return w;
  endfunction

  // scenarios
  longint figure_start;
  longint figure_end;
  int     figure_ctbs;
  int     figure_limit;
  int     expect_bus;
  int     expect_min_reads;
  int     expect_releases [$];
  int     reset_after;

  task automatic build();
    int j;
    case (test)
      "basic8", "basic10", "bi_same": begin
        int bd;
        bd = test == "basic10" ? 10 : 8;
        make_picture(0, 200, 120, bd, 11, 1);
        make_picture(1, 200, 120, bd, 12, 0);
        make_picture(2, 200, 120, bd, 13, 1);
        j = new_job(200, 120, bd, '{0, 1, 2});
        random_pus(j, 40, 200, 3, test == "bi_same");
        if (test == "bi_same") begin
          add_pu(j, 64, 64, 64, 32, 1, 1, 1, 1, 13, -7, 13, -7);
          add_pu(j, 0, 0, 32, 32, 1, 1, 2, 2, -5, 22, 6, -1);
        end
        j = new_job(200, 120, bd, '{2, 0});
        random_pus(j, 30, 60, 2, test == "bi_same");
      end
      "far": begin
        make_picture(0, 136, 72, 10, 21, 1);
        make_picture(1, 136, 72, 10, 22, 0);
        j = new_job(136, 72, 10, '{0, 1});
        for (int n = 0; n < 30; n++) begin
          int w;
          int h;
          int big [4] = '{32767, -32768, 32700, -32001};
          random_shape(w, h);
          if (w > 64 || h > 64) begin
            continue;
          end
          add_pu(j, $urandom_range(1) * 64, 0, w, h, 1, n % 2, 0, 1, big[n % 4],
                 $urandom_range(1) ? big[(n + 1) % 4] : $urandom_range(40) - 20, $urandom_range(1) ? big[(n + 2) % 4] : 9,
                 big[(n + 3) % 4]);
        end
      end
      "weighted8", "weighted10": begin
        int bd;
        bd = test == "weighted10" ? 10 : 8;
        make_picture(0, 128, 64, bd, 31, 1);
        make_picture(1, 128, 64, bd, 32, 1);
        for (int n = 0; n < 4; n++) begin
          j = new_job(128, 64, bd, '{0, 1});
          jobs[j].weighted     = 1;
          jobs[j].luma_denom   = n == 0 ? 7 : $urandom_range(7);
          jobs[j].chroma_denom = n == 0 ? 7 : $urandom_range(7);
          jobs[j].weight[0]    = random_weight(jobs[j].luma_denom, jobs[j].chroma_denom);
          jobs[j].weight[1]    = random_weight(jobs[j].luma_denom, jobs[j].chroma_denom);
          if (n == 0) begin
            // large weights on samples at the top of the range, where predSamples pass 2^15
            jobs[j].weight[0].luma_weight = 9'd255;
            jobs[j].weight[1].luma_weight = 9'd250;
            jobs[j].weight[0].luma_offset = 11'd127;
          end
          random_pus(j, 12, 40, 2, 1'b0);
          add_pu(j, 0, 0, 64, 64, 1, 0, 0, 0, 2, 2, 0, 0);
          add_pu(j, 64, 0, 64, 64, 1, 1, 0, 1, 2, 2, 6, 10);
        end
        // half-sample positions on the tap-sign pattern, weighted and not
        make_picture(2, 128, 64, bd, 33, 2);
        for (int n = 0; n < 2; n++) begin
          j = new_job(128, 64, bd, '{2, 0});
          jobs[j].weighted     = n;
          jobs[j].luma_denom   = 6;
          jobs[j].chroma_denom = 6;
          jobs[j].weight[0]    = random_weight(6, 6);
          jobs[j].weight[1]    = random_weight(6, 6);
          jobs[j].weight[0].luma_weight = 9'd20;
          add_pu(j, 0, 0, 32, 32, 1, 0, 0, 0, 2, 2, 0, 0);
          add_pu(j, 32, 0, 32, 32, 1, 1, 0, 0, 2, 2, 2, 2);
          add_pu(j, 64, 0, 64, 64, 1, 1, 0, 1, 2, 2, 2, 2);
        end
      end
      "grey": begin
        make_picture(0, 128, 64, 10, 41, 1);
        refs[1] = refs[0];
        refs[1].grey = 1'b1;
        j = new_job(128, 64, 10, '{0, 1});
        for (int n = 0; n < 12; n++) begin
          add_pu(j, 16 * (n % 8), 16 * (n / 8), 16, 16, n % 3 != 1, n % 3 != 0, 1, n % 2, 4 * n + 1, 3 - n, -n, 2 * n);
        end
        add_pu(j, 64, 0, 64, 64, 1, 0, 1, 1, 5, 5, 0, 0);
      end
      "watermark": begin
        make_picture(0, 192, 128, 8, 51, 0);
        make_picture(1, 192, 128, 8, 52, 1);
        wm.active      = 1'b1;
        wm.job         = 4'd9;
        wm.sample_rows = '0;
        wm_step        = 4;
        j = new_job(192, 128, 8, '{0, 1});
        jobs[j].in_flight_slot = 0;
        for (int y = 0; y < 128; y += 32) begin
          for (int x = 0; x < 192; x += 32) begin
            add_pu(j, x, y, 32, 32, 1, (x / 32) % 2, 0, 1, 4 * ((x / 32) % 3) - 3, 4 * ((y / 32) % 3) - 2 + 40, 1, 1);
          end
        end
      end
      "wm_third", "wm_own": begin
        // the watermark names a third job, fully written, for the first 3000 cycles, then the reference or
        // the reading picture
        make_picture(0, 192, 128, 8, 53, 0);
        make_picture(1, 192, 128, 8, 54, 1);
        wm.active      = 1'b1;
        wm.job         = 4'd5;
        wm.sample_rows = '1;
        wm_switch      = 3000;
        j = new_job(192, 128, 8, '{0, 1});
        jobs[j].in_flight_slot = 0;
        wm_next_job    = test == "wm_own" ? jobs[j].job : flight_job;
        for (int y = 0; y < 128; y += 32) begin
          for (int x = 0; x < 192; x += 32) begin
            add_pu(j, x, y, 32, 32, 1, (x / 32) % 2, 0, 1, 4 * ((x / 32) % 3) - 3, 4 * ((y / 32) % 3) - 2 + 40, 1, 1);
          end
        end
      end
      "release_reuse": begin
        make_picture(0, 128, 64, 8, 5, 1);
        make_picture(1, 128, 64, 8, 6, 0);
        make_picture(2, 128, 64, 8, 5, 0);
        refs[2].luma_base   = refs[2].luma_base + 64'h1000;
        refs[2].chroma_base = refs[2].chroma_base + 64'h1000;
        j = new_job(128, 64, 8, '{0});
        add_pu(j, 0, 0, 64, 64, 1, 0, 0, 0, 8, 8, 0, 0);
        add_pu(j, 64, 0, 64, 64, 1, 0, 0, 0, 0, 0, 0, 0);
        j = new_job(128, 64, 8, '{1});
        jobs[j].release_valid    = 16'h0005;
        jobs[j].release_id[0]    = 5;
        jobs[j].release_id[2]    = 17;
        expect_releases          = '{5, 17};
        add_pu(j, 0, 0, 16, 16, 1, 0, 0, 0, 0, 0, 0, 0);
        j = new_job(128, 64, 8, '{2});
        add_pu(j, 0, 0, 64, 64, 1, 0, 0, 0, 8, 8, 0, 0);
        add_pu(j, 64, 0, 64, 64, 1, 0, 0, 0, 0, 0, 0, 0);
      end
      "abort": begin
        make_picture(0, 128, 64, 8, 91, 1);
        make_picture(1, 128, 64, 8, 92, 0);
        j = new_job(128, 64, 8, '{0, 1});
        jobs[j].abort_after = 2;
        for (int n = 0; n < 6; n++) begin
          add_pu(j, 16 * n + (n >= 3 ? 16 : 0), 8, 16, 16, 1, n % 2, 0, 1, 5 * n - 7, 3 - n, 2 * n, -n);
        end
        j = new_job(128, 64, 8, '{1, 0});
        random_pus(j, 8, 40, 2, 1'b0);
      end
      "bus_error": begin
        // four pictures, each sent once the last is out, must each read the failing tile again; two more
        // sent right behind them may share a failing read, and each still gets its event
        make_picture(0, 128, 64, 8, 61, 0);
        error_addr = tile_addr(refs[0].luma_base, refs[0].pitch, 16, 64);
        for (int n = 0; n < 6; n++) begin
          j = new_job(128, 64, 8, '{0});
          jobs[j].after_previous = n < 4;
          add_pu(j, 64, 16, 16, 16, 1, 0, 0, 0, 0, 0, 0, 0);
        end
        expect_bus       = 6;
        expect_min_reads = 4;
      end
      "reset_mid": begin
        make_picture(0, 128, 64, 10, 71, 1);
        make_picture(1, 128, 64, 10, 72, 0);
        j = new_job(128, 64, 10, '{0, 1});
        random_pus(j, 20, 40, 2, 1'b0);
        reset_after = 500;
      end
      "perf_bi16", "perf_bi8", "perf_pu64", "perf_random": begin
        int size;
        make_picture(0, 320, 192, 10, 81, 0);
        make_picture(1, 320, 192, 10, 82, 0);
        size = test == "perf_bi8" ? 8 : test == "perf_pu64" ? 64 : 16;
        j = new_job(320, 192, 10, '{0, 1});
        for (int c = 0; c < 10; c++) begin
          for (int y = 0; y < 64; y += size) begin
            for (int x = 0; x < 64; x += size) begin
              if (test == "perf_random") begin
                add_pu(j, 64 * (c % 5) + x, 64 * (c / 5) + 64 + y, size, size, 1, 1, 0, 1,
                       $urandom_range(512) - 256, $urandom_range(256) - 128, $urandom_range(512) - 256,
                       $urandom_range(256) - 128);
              end else begin
                add_pu(j, 64 * (c % 5) + x, 64 * (c / 5) + 64 + y, size, size, 1, 1, 0, 1, 37, -23, -26, 15);
              end
            end
          end
        end
        figure_ctbs  = 10;
        figure_limit = test == "perf_bi16" || test == "perf_pu64" ? 2300 : 0;
      end
      default: begin
        $error("unknown test %s", test);
      end
    endcase
  endtask

  initial begin
    mv_valid     = 1'b0;
    send_valid   = 1'b0;
    mv           = '0;
    wm           = '0;
    errors       = 0;
    cycles       = 0;
    checked      = 0;
    out_pu       = 0;
    pic_ends     = 0;
    bus_events   = 0;
    in_pu        = 1'b0;
    checking     = 1'b1;
    error_addr   = -1;
    error_reads  = 0;
    reads        = 0;
    backpressure = 20;
    wm_step      = 0;
    wm_switch    = 0;
    wm_next_job  = 0;
    flight_job   = 9;
    expect_bus   = 0;
    expect_min_reads = 0;
    figure_ctbs  = 0;
    reset_after  = 0;
    for (int k = 0; k < MAX_PICS; k++) begin
      refs[k] = '{default: 0};
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "basic8";
    end
    work = {"work_", test};
    void'($system({"mkdir -p ", work}));
    model_fd = $fopen({work, "/predict_in.txt"}, "w");
    build();
    for (int k = 0; k < MAX_PICS; k++) begin
      if (refs[k].width != 0 && !refs[k].grey) begin
        store_picture(k);
      end
    end
    model_jobs(error_addr >= 0 ? 2 : -1, error_addr >= 0 ? 2 : -1);
    run_model();

    repeat (4) @(posedge i_clk);
    if (reset_after != 0) begin
      // a first run is cut by a reset in the middle of a PU; nothing of it is checked
      checking = 1'b0;
      i_rst_n  = 1'b1;
      fork
        begin
          for (int j = 0; j < jobs.size(); j++) begin
            send_job(j);
          end
        end
        begin
          repeat (reset_after) @(posedge i_clk);
        end
      join_any
      disable fork;
      i_rst_n    <= 1'b0;
      send_valid = 1'b0;
      repeat (3) @(posedge i_clk);
      in_pu      = 1'b0;
      out_pu     = 0;
      kind_q.delete();
      ctb_q.delete();
      checked    = 0;
      pic_ends   = 0;
      checking   = 1'b1;
      i_rst_n   <= 1'b1;
      // the first record goes in with the first cycle out of reset
    end else begin
      i_rst_n = 1'b1;
      @(posedge i_clk);
    end
    figure_start = cycles;
    for (int j = 0; j < jobs.size(); j++) begin
      if (jobs[j].after_previous) begin
        wait (out_pu == jobs[j].first_pu);
      end
      send_job(j);
    end
    wait (pic_ends == jobs.size() && out_pu == pus.size());
    figure_end = cycles;
    repeat (600) @(posedge i_clk);

    if (expect_bus != 0 && (bus_events != expect_bus || error_reads < expect_min_reads || error_reads > expect_bus))
    begin
      $error("%0d BUS events and %0d reads of the failing tile, expected %0d events and %0d to %0d reads", bus_events,
             error_reads, expect_bus, expect_min_reads, expect_bus);
      errors++;
    end
    if (expect_bus == 0 && bus_events != 0) begin
      $error("%0d unexpected BUS events", bus_events);
      errors++;
    end
    bus_jobs.sort();
    foreach (bus_jobs[i]) begin
      if (expect_bus != 0 && bus_jobs[i] != jobs[i].job) begin
        $error("BUS event %0d names job %0d, expected %0d", i, bus_jobs[i], jobs[i].job);
        errors++;
      end
    end
    if (kind_q.size() != 0) begin
      $error("%0d records sent never came out", kind_q.size());
      errors++;
    end
    if (releases != expect_releases) begin
      $error("released %p, expected %p", releases, expect_releases);
      errors++;
    end
    $display("%s: %0d pictures, %0d PUs checked against the model, %0d reads, %0d cycles", test, jobs.size(), checked,
             reads, figure_end - figure_start);
    if (figure_ctbs != 0) begin
      $display("%s: %0d cycles a 64x64 CTB over %0d CTBs (%0d tile reads)", test,
               (figure_end - figure_start) / figure_ctbs, figure_ctbs, reads);
      if (figure_limit != 0 && (figure_end - figure_start) / figure_ctbs > figure_limit) begin
        $error("over the %0d-cycle limit", figure_limit);
        errors++;
      end
    end
    if (errors == 0 && checked == pus.size() && pus.size() != 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors, %0d of %0d PUs checked", errors, checked, pus.size());
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
