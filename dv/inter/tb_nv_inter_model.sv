module tb_nv_inter_model;

  import nv_pkg::*;
  import nv_axi_pkg::*;
  import tb_dump_pkg::*;

  localparam int unsigned WATCHDOG = 20_000_000;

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

  assign wm = '0;

  int     errors;
  longint cycles;
  string  clip;
  string  dump;

  function automatic longint slot_base(input int slot);
    return 64'h0100_0000 * longint'(slot + 1);
  endfunction

  // reference pictures in the tiled layout of the reference copy
  byte unsigned mem [longint];

  function automatic longint tile_addr(input longint base, input int pitch, input int row, input int byte_pos);
    return base + longint'(8 * pitch) * longint'(row / 8) + longint'(256 * (byte_pos / 32)) + longint'(32 * (row % 8))
           + longint'(byte_pos % 32);
  endfunction

  function automatic int ref_pitch(input int width, input int wide);
    return (width * (wide != 0 ? 2 : 1) + 63) / 64 * 64;
  endfunction

  function automatic longint chroma_base(input int slot, input int width, input int height, input int wide);
    return slot_base(slot) + (longint'(8 * ref_pitch(width, wide)) * longint'((height + 7) / 8) + 255) / 256 * 256;
  endfunction

  // a planar picture of the model's dump goes to memory as its tiled copy
  function automatic int load_tiled(input string path, input int slot, input int width, input int height,
                                    input int wide, input int bd_luma, input int bd_chroma);
    int fd;
    int pitch;
    pitch = ref_pitch(width, wide);
    fd    = $fopen(path, "rb");
    if (fd == 0) begin
      return 1;
    end
    for (int c = 0; c < 3; c++) begin
      int w;
      int h;
      w = c == 0 ? width : width / 2;
      h = c == 0 ? height : height / 2;
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          int     v;
          int     b;
          longint base;
          v = $fgetc(fd);
          if (wide != 0) begin
            v = v | ($fgetc(fd) << 8);
          end
          b    = c == 0 ? x : 2 * x + c - 1;
          base = c == 0 ? slot_base(slot) : chroma_base(slot, width, height, wide);
          if (wide != 0) begin
            v = v << (16 - (c == 0 ? bd_luma : bd_chroma));
            mem[tile_addr(base, pitch, y, 2 * b)]     = 8'(v);
            mem[tile_addr(base, pitch, y, 2 * b + 1)] = 8'(v >> 8);
          end else begin
            mem[tile_addr(base, pitch, y, b)] = 8'(v);
          end
        end
      end
    end
    $fclose(fd);
    return 0;
  endfunction

  // pictures, slices and the reference slots of each picture
  typedef struct {
    int     poc;
    int     decode_index;
    int     width;
    int     height;
    int     log2_ctb;
    int     bd_luma;
    int     bd_chroma;
    int     wide;
    int     weighted_pred;
    int     weighted_bipred;
    rec_t   slices[$];
    rec_t   weights[$][$];
    int     slot_poc[16];
    int     slots;
  } picture_t;

  picture_t pics[$];
  int       poc_index[int];

  function automatic int slot_of(input int p, input int poc);
    for (int s = 0; s < pics[p].slots; s++) begin
      if (pics[p].slot_poc[s] == poc) begin
        return s;
      end
    end
    return 0;
  endfunction

  // memory: per-ID queues, random latency, IDs served in random order with beats interleaved
  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    longint due;
  } mem_req_t;

  mem_req_t id_q[8][$];

  always_ff @(posedge i_clk) begin
    req_ready   <= i_rst_n && ($urandom_range(99) < 80);
    ipred_ready <= i_rst_n && ($urandom_range(99) < 80);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && req_valid && req_ready) begin
      mem_req_t r;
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
        beat.error  = 1'b0;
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

  // PUs sent, with what the check needs of their slice
  typedef struct {
    int     pic;
    int     ctb_x;
    int     ctb_y;
    mv_pu_t pu;
    int     weighted;
    int     luma_denom;
    int     chroma_denom;
    int     slice;
    int     index;
  } sent_pu_t;

  sent_pu_t sent_q[$];
  int       checked_pus;
  int       total_pus;
  int       pic_ends;
  int       beat_index;
  int       pu_luma_beats;
  int       pu_total_beats;
  sent_pu_t cur;
  logic     in_pu;

  // reference pictures of the picture go to memory before its first record is sent
  function automatic void load_references(input int p);
    for (int s = 0; s < pics[p].slots; s++) begin
      string path;
      if (poc_index.exists(pics[p].slot_poc[s])) begin
        path = $sformatf("%s/sao_%04d.yuv", dump, pics[poc_index[pics[p].slot_poc[s]]].decode_index);
        if (load_tiled(path, s, pics[p].width, pics[p].height, pics[p].wide, pics[p].bd_luma,
                       pics[p].bd_chroma) != 0) begin
          $error("cannot read %s", path);
        end
      end
    end
  endfunction

  rec_t slice_recs[$];
  rec_t mv_recs[$];

  // the model's predicted samples of every inter PU, in the order of mv.txt
  int expected [$][$];

  task automatic load_expected();
    int    fd;
    string kind;
    fd = $fopen({dump, "/ipred.txt"}, "r");
    if (fd == 0) begin
      $error("cannot open %s/ipred.txt", dump);
      return;
    end
    foreach (mv_recs[i]) begin
      if (mv_recs[i].kind == "pu") begin
        int n;
        int values[$];
        n = int'(mv_recs[i].values[2]) * int'(mv_recs[i].values[3]) * 3 / 2;
        if ($fscanf(fd, "%s", kind) != 1 || kind != "ipred") begin
          $error("ipred.txt ends before the PUs of mv.txt");
          break;
        end
        for (int k = 0; k < n; k++) begin
          int v;
          void'($fscanf(fd, "%h", v));
          values.push_back(v);
        end
        expected.push_back(values);
      end
    end
    $fclose(fd);
  endtask

  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > longint'(WATCHDOG)) begin
      $error("watchdog: %0d of %0d PUs checked", checked_pus, total_pus);
      $display("TEST FAILED");
      $finish;
    end
    if (err_valid) begin
      $error("unexpected error event");
      errors++;
    end
    if (i_rst_n && ipred_valid && ipred_ready) begin
      if (ipred.kind == K_PIC_END) begin
        pic_ends++;
      end else if (ipred.kind == K_DATA && ipred.beat_kind == IPRED_PU) begin
        if (in_pu || sent_q.size() == 0) begin
          $error("unexpected PU header");
          errors++;
        end else begin
          cur = sent_q.pop_front();
          in_pu          = 1'b1;
          beat_index     = 0;
          pu_luma_beats  = int'(cur.pu.h) * ((int'(cur.pu.w) + 7) / 8);
          pu_total_beats = pu_luma_beats + int'(cur.pu.h) / 2 * ((int'(cur.pu.w) + 7) / 8);
        end
      end else if (ipred.kind == K_DATA && in_pu) begin
        int w;
        int h;
        int row;
        int seg;
        w = int'(cur.pu.w);
        h = int'(cur.pu.h);
        for (int i = 0; i < 8; i++) begin
          int got;
          int want;
          int col;
          got = int'(ipred.payload[SAMPLE_W*i +: SAMPLE_W]);
          if (beat_index < pu_luma_beats) begin
            row  = beat_index / ((w + 7) / 8);
            seg  = beat_index % ((w + 7) / 8);
            col  = seg * 8 + i;
            want = col < w ? expected[cur.index][row * w + col] : got;
          end else begin
            row  = (beat_index - pu_luma_beats) / ((w + 7) / 8);
            seg  = (beat_index - pu_luma_beats) % ((w + 7) / 8);
            col  = seg * 4 + i / 2;
            want = col < w / 2 ? expected[cur.index][w * h + row * w + 2 * col + i % 2] : got;
          end
          if (got != want) begin
            if (errors < 20) begin
              $error("PU %0d %s (%0d,%0d): got %0d, expected %0d", cur.index,
                     beat_index < pu_luma_beats ? "luma" : (i % 2 == 0 ? "Cb" : "Cr"), col, row, got, want);
            end
            errors++;
          end
        end
        beat_index++;
        if (beat_index == pu_total_beats) begin
          in_pu = 1'b0;
          checked_pus++;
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

  task automatic send_beats(input rec_kind_e kind, input logic [PIC_PARAM_BEATS*64-1:0] bits, input int beats);
    for (int i = 0; i < beats; i++) begin
      param_beat_t beat;
      beat = '{aux: AUX_ENTRY, index: PARAM_IDX_W'(i), word: bits[64*i +: 64]};
      send(kind, MV_PAYLOAD_W'(beat));
    end
  endtask


  task automatic load_dumps();
    int p;
    read_file({dump, "/slices.txt"}, slice_recs);
    read_file({dump, "/mv.txt"}, mv_recs);
    p = -1;
    foreach (slice_recs[i]) begin
      rec_t r;
      r = slice_recs[i];
      if (r.kind == "pic") begin
        picture_t pic;
        pic.poc             = int'(r.values[0][31:0]);
        pic.decode_index    = p + 1;
        pic.wide            = int'(r.values[1]);
        pic.width           = int'(r.values[2]);
        pic.height          = int'(r.values[3]);
        pic.log2_ctb        = int'(r.values[7]);
        pic.bd_luma         = int'(r.values[13]);
        pic.bd_chroma       = int'(r.values[14]);
        pic.weighted_pred   = int'(r.values[35]);
        pic.weighted_bipred = int'(r.values[36]);
        pic.slots           = 0;
        pics.push_back(pic);
        p++;
      end else if (r.kind == "slice") begin
        rec_t none[$];
        pics[p].slices.push_back(r);
        pics[p].weights.push_back(none);
        for (int l = 0; l < 2; l++) begin
          for (int n = 0; n < int'(r.values[20 + l]); n++) begin
            int   k;
            int   poc;
            logic seen;
            k    = 22 + 32 * l + 2 * (15 - n);
            poc  = int'(r.values[k + 1][31:0]);
            seen = 1'b0;
            for (int s = 0; s < pics[p].slots; s++) begin
              seen |= pics[p].slot_poc[s] == poc;
            end
            if (!seen && pics[p].slots < 16) begin
              pics[p].slot_poc[pics[p].slots] = poc;
              pics[p].slots++;
            end
          end
        end
      end else if (r.kind == "weight") begin
        pics[p].weights[pics[p].slices.size() - 1].push_back(r);
      end
    end
    foreach (pics[i]) begin
      poc_index[pics[i].poc] = i;
    end
  endtask

  task automatic run_pictures();
    int p;
    int slice;
    int ctb_x;
    int ctb_y;
    p = -1;
    slice = -1;
    foreach (mv_recs[i]) begin
      rec_t r;
      r = mv_recs[i];
      if (r.kind == "pic") begin
        pic_param_t pic;
        logic [PIC_PARAM_BEATS*64-1:0] bits;
        p++;
        slice = -1;
        // earlier pictures stay in the model while this one is read; wait for the last PU of the previous one
        wait (sent_q.size() == 0 && !in_pu);
        load_references(p);
        pic = '0;
        pic.job              = 4'd1;
        pic.poc              = 32'(pics[p].poc);
        pic.width            = X_W'(pics[p].width);
        pic.height           = Y_W'(pics[p].height);
        pic.log2_ctb         = 3'(pics[p].log2_ctb);
        pic.bit_depth_luma   = 4'(pics[p].bd_luma);
        pic.bit_depth_chroma = 4'(pics[p].bd_chroma);
        pic.p010             = pics[p].wide != 0;
        pic.weighted_pred    = pics[p].weighted_pred != 0;
        pic.weighted_bipred  = pics[p].weighted_bipred != 0;
        for (int s = 0; s < pics[p].slots; s++) begin
          pic.refs[s].valid       = 1'b1;
          pic.refs[s].poc         = 32'(pics[p].slot_poc[s]);
          pic.refs[s].pitch           = PITCH_W'(ref_pitch(pics[p].width, pics[p].wide));
          pic.refs[s].ref_luma_base   = addr_t'(slot_base(s));
          pic.refs[s].ref_chroma_base = addr_t'(chroma_base(s, pics[p].width, pics[p].height, pics[p].wide));
          // the decode index numbers the pictures of a clip, so a slot filled again never meets its old lines
          pic.refs[s].pic_id          = pic_id_t'(poc_index.exists(pics[p].slot_poc[s])
                                                  ? pics[poc_index[pics[p].slot_poc[s]]].decode_index : 511);
        end
        bits = '0;
        bits[$bits(pic_param_t)-1:0] = pic;
        send_beats(K_PIC, bits, PIC_PARAM_BEATS);
      end else if (r.kind == "ctu") begin
        ctu_info_t info;
        info  = ctu_info_t'(pack(r.values, '{4, 8, 8, 16, 16, 16, 9, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}));
        ctb_x = int'(info.ctb_x);
        ctb_y = int'(info.ctb_y);
        if (slice + 1 < pics[p].slices.size() && pics[p].slices[slice + 1].values[1] == value_t'(info.addr_ts)) begin
          slice_param_t sp;
          logic [PIC_PARAM_BEATS*64-1:0] bits;
          slice++;
          sp = '0;
          sp.slice_type               = slice_type_e'(pics[p].slices[slice].values[4]);
          sp.luma_log2_weight_denom   = 3'(pics[p].slices[slice].values[86]);
          sp.chroma_log2_weight_denom = 3'(pics[p].slices[slice].values[87]);
          sp.weights_present          = pics[p].slices[slice].values[88][0];
          bits = '0;
          bits[$bits(slice_param_t)-1:0] = sp;
          send_beats(K_SLICE, bits, SLICE_PARAM_BEATS);
          for (int k = 0; k < pics[p].weights[slice].size(); k++) begin
            rec_t        w;
            weight_t     wt;
            param_beat_t beat;
            w          = pics[p].weights[slice][k];
            wt         = weight_t'(pack(w.values[1:6], '{12, 9, 12, 9, 11, 9}));
            beat       = '0;
            beat.aux   = AUX_WEIGHT;
            beat.index = PARAM_IDX_W'(w.values[0]);
            beat.word  = 64'(wt);
            send(K_AUX, MV_PAYLOAD_W'(beat));
          end
        end
        send(K_CTU, MV_PAYLOAD_W'(info));
      end else if (r.kind == "pu") begin
        sent_pu_t s;
        mv_pu_t   pu;
        slice_type_e st;
        pu = '0;
        pu.x          = 6'(r.values[0]);
        pu.y          = 6'(r.values[1]);
        pu.w          = 7'(r.values[2]);
        pu.h          = 7'(r.values[3]);
        pu.pred_l0    = r.values[4][0];
        pu.pred_l1    = r.values[5][0];
        pu.ref_l0     = '{grey: r.values[6][0], slot: SLOT_W'(slot_of(p, int'(r.values[7][31:0])))};
        pu.ref_l1     = '{grey: r.values[8][0], slot: SLOT_W'(slot_of(p, int'(r.values[9][31:0])))};
        pu.ref_idx_l0 = REF_IDX_W'(r.values[10]);
        pu.ref_idx_l1 = REF_IDX_W'(r.values[11]);
        pu.mv_l0.y    = MV_W'(r.values[12]);
        pu.mv_l0.x    = MV_W'(r.values[13]);
        pu.mv_l1.y    = MV_W'(r.values[14]);
        pu.mv_l1.x    = MV_W'(r.values[15]);
        pu.last_in_cu = r.values[16][0];
        st = slice_type_e'(pics[p].slices[slice].values[4]);
        s.pic          = p;
        s.ctb_x        = ctb_x;
        s.ctb_y        = ctb_y;
        s.pu           = pu;
        s.slice        = slice;
        s.weighted     = pics[p].slices[slice].values[88][0] &&
                         ((st == SLICE_P && pics[p].weighted_pred != 0) || (st == SLICE_B && pics[p].weighted_bipred != 0));
        s.index        = total_pus;
        s.luma_denom   = int'(pics[p].slices[slice].values[86]);
        s.chroma_denom = int'(pics[p].slices[slice].values[87]);
        sent_q.push_back(s);
        total_pus++;
        send(K_DATA, MV_PAYLOAD_W'(pu));
      end else if (r.kind == "ctu_end") begin
        send(K_CTU_END, '0);
      end else if (r.kind == "pic_end") begin
        send(K_PIC_END, '0);
      end
    end
  endtask

  initial begin
    mv_valid    = 1'b0;
    send_valid  = 1'b0;
    mv          = '0;
    errors      = 0;
    cycles      = 0;
    checked_pus = 0;
    total_pus   = 0;
    pic_ends    = 0;
    in_pu       = 1'b0;
    if (!$value$plusargs("clip=%s", clip)) begin
      $error("no +clip");
      $display("TEST FAILED");
      $finish;
    end
    dump = "model_dump";
    void'($value$plusargs("dump=%s", dump));
    if ($system($sformatf("../../dv/mvd/model_dump.sh %s %s", clip, dump)) != 0) begin
      $error("the reference model did not run on %s", clip);
      $display("TEST FAILED");
      $finish;
    end
    load_dumps();
    load_expected();
    repeat (4) @(posedge i_clk);
    i_rst_n = 1'b1;
    @(posedge i_clk);
    run_pictures();
    wait (pic_ends == pics.size());
    repeat (20) @(posedge i_clk);
    $display("%s: %0d pictures, %0d PUs checked against the model's predictions, %0d cycles", clip, pics.size(),
             checked_pus, cycles);
    if (errors == 0 && pics.size() != 0 && checked_pus == total_pus && sent_q.size() == 0
        && expected.size() == total_pus) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches, %0d of %0d PUs checked", errors, checked_pus, total_pus);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
