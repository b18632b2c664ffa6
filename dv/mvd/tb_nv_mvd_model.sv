module tb_nv_mvd_model;

  import nv_pkg::*;
  import nv_axi_pkg::*;
  import tb_dump_pkg::*;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam longint MF_REGION = 64'h1000_0000;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = ~i_clk;

  logic         cu_valid;
  logic         cu_ready;
  cu_rec_t      cu;
  logic         mf_req_valid;
  logic         mf_req_ready;
  mem_rd_req_t  mf_req;
  logic         mf_data_valid;
  mem_rd_data_t mf_data;
  watermark_t   wm;
  logic         mv_valid;
  logic         mv_ready;
  mv_rec_t      mv;
  logic         edge_valid;
  logic         edge_ready;
  edge_rec_t    edge_rec;
  logic         mf_valid;
  logic         mf_ready;
  mf_rec_t      mf;

  nv_mvd #(
    .NUM_STREAMS(16),
    .MAX_PIC_WIDTH(4096),
    .MAX_PIC_HEIGHT(2176),
    .MAX_BIT_DEPTH(10)
  ) dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_cu_valid(cu_valid),
    .o_cu_ready(cu_ready),
    .i_cu(cu),
    .o_mf_rd_req_valid(mf_req_valid),
    .i_mf_rd_req_ready(mf_req_ready),
    .o_mf_rd_req(mf_req),
    .i_mf_rd_data_valid(mf_data_valid),
    .i_mf_rd_data(mf_data),
    .i_wm(wm),
    .o_mv_valid(mv_valid),
    .i_mv_ready(mv_ready),
    .o_mv(mv),
    .o_motion_edge_valid(edge_valid),
    .i_motion_edge_ready(edge_ready),
    .o_motion_edge(edge_rec),
    .o_mf_valid(mf_valid),
    .i_mf_ready(mf_ready),
    .o_mf(mf)
  );

  assign wm = '0;

  int     errors;
  longint cycles;
  string  clip;
  string  dump;

  // pictures
  typedef struct {
    int     poc;
    int     width;
    int     height;
    int     log2_ctb;
    int     tmvp;
    int     log2_pml;
    rec_t   slices[$];
    int     slot_poc[16];
    int     slots;
    bit     long_term[int];
  } picture_t;

  picture_t pics[$];
  int       poc_index[int];
  value_t   mf_mem[longint];

  function automatic longint mf_base(input int index);
    return MF_REGION + longint'(index) * 64'h10_0000;
  endfunction

  function automatic int slot_of(input int p, input int poc);
    for (int s = 0; s < pics[p].slots; s++) begin
      if (pics[p].slot_poc[s] == poc) begin
        return s;
      end
    end
    return 0;
  endfunction

  // expected streams
  mv_pu_t       exp_pu_q[$];
  logic         exp_pu_mask_q[$][2];
  value_t       exp_edge_q[$];
  mf_entry_t    exp_mf_q[$];
  int           pus_seen;
  int           edges_seen;
  int           mf_seen;
  int           pic_ends;

  always_ff @(posedge i_clk) begin
    mv_ready     <= i_rst_n && $urandom_range(99) < 80;
    edge_ready   <= i_rst_n && $urandom_range(99) < 80;
    mf_ready     <= i_rst_n && $urandom_range(99) < 80;
    mf_req_ready <= i_rst_n && $urandom_range(99) < 80;
  end

  // collocated reads from the memory image of earlier pictures' fields
  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    longint due;
  } mf_read_t;

  mf_read_t mf_q[$];

  always @(posedge i_clk) begin
    if (i_rst_n && mf_req_valid && mf_req_ready) begin
      mf_read_t r;
      r.addr  = longint'(mf_req.addr);
      r.beats = int'(mf_req.len) + 1;
      r.sent  = 0;
      r.due   = cycles + longint'($urandom_range(300, 40));
      mf_q.push_back(r);
    end
  end

  always @(posedge i_clk) begin
    mf_data_valid <= 1'b0;
    if (i_rst_n && mf_q.size() != 0 && mf_q[0].due <= cycles) begin
      mem_rd_data_t beat;
      beat = '0;
      for (int half = 0; half < 2; half++) begin
        longint a;
        a = mf_q[0].addr + longint'(32 * mf_q[0].sent + 16 * half);
        if (mf_mem.exists(a)) begin
          beat.data[128*half +: 128] = mf_mem[a];
        end
      end
      mf_q[0].sent++;
      beat.last = mf_q[0].sent == mf_q[0].beats;
      if (beat.last) begin
        void'(mf_q.pop_front());
      end
      mf_data_valid <= 1'b1;
      mf_data       <= beat;
    end
  end

  // checkers
  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > longint'(WATCHDOG)) begin
      $error("watchdog: %0d PUs, %0d edge beats, %0d motion entries", pus_seen, edges_seen, mf_seen);
      $display("TEST FAILED");
      $finish;
    end
    if (mv_valid && mv_ready && mv.kind == K_DATA) begin
      mv_pu_t got;
      got = mv_pu_t'(mv.payload[$bits(mv_pu_t)-1:0]);
      if (exp_pu_q.size() == 0) begin
        $error("unexpected PU");
        errors++;
      end else begin
        mv_pu_t want;
        logic   use0;
        logic   use1;
        want = exp_pu_q.pop_front();
        use0 = want.pred_l0;
        use1 = want.pred_l1;
        if (got.x != want.x || got.y != want.y || got.w != want.w || got.h != want.h ||
            got.pred_l0 != want.pred_l0 || got.pred_l1 != want.pred_l1 || got.last_in_cu != want.last_in_cu ||
            (use0 && (got.ref_l0 != want.ref_l0 || got.ref_idx_l0 != want.ref_idx_l0 || got.mv_l0 != want.mv_l0)) ||
            (use1 && (got.ref_l1 != want.ref_l1 || got.ref_idx_l1 != want.ref_idx_l1 || got.mv_l1 != want.mv_l1))) begin
          if (errors < 20) begin
            $error("PU %0d at %0d,%0d %0dx%0d: got L0 %0d idx %0d slot %0d (%0d,%0d) L1 %0d idx %0d slot %0d (%0d,%0d)",
                   pus_seen, got.x, got.y, got.w, got.h, got.pred_l0, got.ref_idx_l0, got.ref_l0.slot, got.mv_l0.x,
                   got.mv_l0.y, got.pred_l1, got.ref_idx_l1, got.ref_l1.slot, got.mv_l1.x, got.mv_l1.y);
            $display("        expected L0 %0d idx %0d slot %0d (%0d,%0d) L1 %0d idx %0d slot %0d (%0d,%0d)",
                     want.pred_l0, want.ref_idx_l0, want.ref_l0.slot, want.mv_l0.x, want.mv_l0.y, want.pred_l1,
                     want.ref_idx_l1, want.ref_l1.slot, want.mv_l1.x, want.mv_l1.y);
          end
          errors++;
        end
      end
      pus_seen++;
    end
    if (edge_valid && edge_ready && edge_rec.kind == K_DATA) begin
      if (exp_edge_q.size() == 0) begin
        $error("unexpected edge beat");
        errors++;
      end else begin
        value_t want;
        want = exp_edge_q.pop_front();
        if (edge_rec.payload[127:0] != want) begin
          if (errors < 20) begin
            $error("edge beat %0d (%s): got %h, expected %h", edges_seen, edge_rec.beat_kind.name(),
                   edge_rec.payload[127:0], want);
          end
          errors++;
        end
      end
      edges_seen++;
    end
    if (mf_valid && mf_ready && mf.kind == K_DATA) begin
      if (exp_mf_q.size() == 0) begin
        $error("unexpected motion entry");
        errors++;
      end else begin
        mf_entry_t want;
        mf_entry_t got;
        want = exp_mf_q.pop_front();
        got  = mf_entry_t'(mf.payload[$bits(mf_entry_t)-1:0]);
        if (got != want) begin
          if (errors < 20) begin
            $error("motion entry %0d: got %h, expected %h", mf_seen, got, want);
          end
          errors++;
        end
      end
      mf_seen++;
    end
    if (mv_valid && mv_ready && mv.kind == K_PIC_END) begin
      pic_ends++;
    end
  end

  // stimulus
  // the tasks set send_valid and one process drives cu_valid from it, because Verilator commits the
  // nonblocking assignments of a variable in the order of their statements, not in the order they ran, so
  // the clear at the end of one record undid the set of the next one
  logic send_valid;

  always @(send_valid) cu_valid <= send_valid;

  task automatic send(input rec_kind_e kind, input logic [CU_PAYLOAD_W-1:0] payload);
    cu.kind    <= kind;
    cu.payload <= payload;
    send_valid = 1'b1;
    @(posedge i_clk);
    while (!cu_ready) begin
      @(posedge i_clk);
    end
    send_valid = 1'b0;
  endtask

  task automatic send_beats(input rec_kind_e kind, input logic [PIC_PARAM_BEATS*64-1:0] bits, input int beats);
    for (int i = 0; i < beats; i++) begin
      param_beat_t beat;
      beat = '{aux: AUX_ENTRY, index: PARAM_IDX_W'(i), word: bits[64*i +: 64]};
      send(kind, CU_PAYLOAD_W'(beat));
    end
  endtask

  function automatic slice_param_t slice_params(input int p, input rec_t r);
    slice_param_t s;
    s = '0;
    s.segment_addr_ts      = CTB_ADDR_W'(r.values[1]);
    s.slice_type           = slice_type_e'(r.values[4]);
    s.temporal_mvp_enabled = r.values[15][0];
    s.collocated_from_l0   = r.values[16][0];
    s.collocated_ref_idx   = REF_IDX_W'(r.values[17]);
    s.mvd_l1_zero          = r.values[18][0];
    s.max_num_merge_cand   = 3'(r.values[19]);
    s.num_ref_idx_l0       = 5'(r.values[20]);
    s.num_ref_idx_l1       = 5'(r.values[21]);
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < 16; i++) begin
        int k;
        ref_entry_t e;
        k = 22 + 32 * l + 2 * (15 - i);
        e.grey = r.values[k][0];
        e.slot = SLOT_W'(slot_of(p, int'(r.values[k + 1][31:0])));
        if (l == 0) begin
          s.list0[i] = e;
        end else begin
          s.list1[i] = e;
        end
      end
    end
    return s;
  endfunction

  rec_t slice_recs[$];
  rec_t cu_recs[$];
  rec_t mv_recs[$];
  rec_t edge_recs[$];
  rec_t mf_recs[$];

  task automatic load_dumps();
    int p;
    read_file({dump, "/slices.txt"}, slice_recs);
    read_file({dump, "/cu.txt"}, cu_recs);
    read_file({dump, "/mv.txt"}, mv_recs);
    read_file({dump, "/edges.txt"}, edge_recs);
    read_file({dump, "/mf.txt"}, mf_recs);

    // pictures and their slices; slots are handed out per picture in order of first use
    p = -1;
    foreach (slice_recs[i]) begin
      rec_t r;
      r = slice_recs[i];
      if (r.kind == "pic") begin
        picture_t pic;
        pic.poc      = int'(r.values[0][31:0]);
        pic.width    = int'(r.values[2]);
        pic.height   = int'(r.values[3]);
        pic.log2_ctb = int'(r.values[7]);
        pic.tmvp     = int'(r.values[33]);
        pic.log2_pml = int'(r.values[34]);
        pic.slots    = 0;
        pics.push_back(pic);
        p++;
      end else if (r.kind == "slice") begin
        pics[p].slices.push_back(r);
        for (int l = 0; l < 2; l++) begin
          for (int n = 0; n < int'(r.values[20 + l]); n++) begin
            int k;
            int poc;
            logic seen;
            k   = 22 + 32 * l + 2 * (15 - n);
            poc = int'(r.values[k + 1][31:0]);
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
      end
    end

    // motion fields in memory and the expected mf entries
    p = -1;
    begin
      int ctb_x;
      int ctb_y;
      int x;
      int y;
      foreach (mf_recs[i]) begin
        rec_t r;
        r = mf_recs[i];
        if (r.kind == "pic") begin
          p++;
        end else if (r.kind == "ctu") begin
          ctb_x = int'(r.values[1]);
          ctb_y = int'(r.values[2]);
          x = ctb_x << pics[p].log2_ctb;
          y = ctb_y << pics[p].log2_ctb;
        end else if (r.kind == "mf") begin
          mf_entry_t e;
          longint stride;
          int w_ctb;
          e = mf_entry_t'(pack(r.values, '{1, 1, 1, 1, 8, 8, 16, 16, 16, 16}));
          exp_mf_q.push_back(e);
          // the dumps carry no marking, so a reference is taken as long-term where the field says so
          if (e.long_term_l0) begin
            pics[p].long_term[pics[p].poc - int'(e.poc_diff_l0)] = 1'b1;
          end
          if (e.long_term_l1) begin
            pics[p].long_term[pics[p].poc - int'(e.poc_diff_l1)] = 1'b1;
          end
          stride = longint'((pics[p].width + 63) / 64 * 64);
          mf_mem[mf_base(p) + longint'(y / 16) * stride + longint'(16 * (x / 16))] = value_t'(e);
          // next block of the CTB inside the picture, raster order
          w_ctb = 1 << pics[p].log2_ctb;
          x += 16;
          if (x >= (ctb_x << pics[p].log2_ctb) + w_ctb || x >= pics[p].width) begin
            x = ctb_x << pics[p].log2_ctb;
            y += 16;
          end
        end
      end
    end

    // expected PUs with reference POCs turned into this picture's slots
    p = -1;
    foreach (mv_recs[i]) begin
      rec_t r;
      r = mv_recs[i];
      if (r.kind == "pic") begin
        p++;
      end else if (r.kind == "pu") begin
        mv_pu_t want;
        want = '0;
        want.x          = 6'(r.values[0]);
        want.y          = 6'(r.values[1]);
        want.w          = 7'(r.values[2]);
        want.h          = 7'(r.values[3]);
        want.pred_l0    = r.values[4][0];
        want.pred_l1    = r.values[5][0];
        want.ref_l0     = '{grey: r.values[6][0], slot: SLOT_W'(slot_of(p, int'(r.values[7][31:0])))};
        want.ref_l1     = '{grey: r.values[8][0], slot: SLOT_W'(slot_of(p, int'(r.values[9][31:0])))};
        want.ref_idx_l0 = REF_IDX_W'(r.values[10]);
        want.ref_idx_l1 = REF_IDX_W'(r.values[11]);
        want.mv_l0.y    = MV_W'(r.values[12]);
        want.mv_l0.x    = MV_W'(r.values[13]);
        want.mv_l1.y    = MV_W'(r.values[14]);
        want.mv_l1.x    = MV_W'(r.values[15]);
        want.last_in_cu = r.values[16][0];
        exp_pu_q.push_back(want);
      end
    end

    foreach (edge_recs[i]) begin
      if (edge_recs[i].kind inside {"v_pu", "v_mv", "h_pu", "h_mv"}) begin
        exp_edge_q.push_back(edge_recs[i].values[0]);
      end
    end
    foreach (pics[i]) begin
      poc_index[pics[i].poc] = i;
    end
  endtask

  task automatic run_pictures();
    int p;
    int next_slice;
    p = -1;
    foreach (cu_recs[i]) begin
      rec_t r;
      r = cu_recs[i];
      if (r.kind == "pic") begin
        pic_param_t pic;
        logic [PIC_PARAM_BEATS*64-1:0] bits;
        p++;
        next_slice = 0;
        pic = '0;
        pic.job                       = 4'd1;
        pic.poc                       = 32'(pics[p].poc);
        pic.width                     = X_W'(pics[p].width);
        pic.height                    = Y_W'(pics[p].height);
        pic.log2_ctb                  = 3'(pics[p].log2_ctb);
        pic.log2_parallel_merge_level = 3'(pics[p].log2_pml);
        pic.temporal_mvp_enabled      = pics[p].tmvp != 0;
        for (int s = 0; s < pics[p].slots; s++) begin
          pic.refs[s].valid = 1'b1;
          pic.refs[s].poc   = 32'(pics[p].slot_poc[s]);
          pic.refs[s].long_term = pics[p].long_term.exists(pics[p].slot_poc[s]);
          if (poc_index.exists(pics[p].slot_poc[s])) begin
            pic.refs[s].mf_base = addr_t'(mf_base(poc_index[pics[p].slot_poc[s]]));
          end
        end
        bits = '0;
        bits[$bits(pic_param_t)-1:0] = pic;
        send_beats(K_PIC, bits, PIC_PARAM_BEATS);
      end else if (r.kind == "ctu") begin
        if (next_slice < pics[p].slices.size() && pics[p].slices[next_slice].values[1] == r.values[4]) begin
          logic [PIC_PARAM_BEATS*64-1:0] bits;
          bits = '0;
          bits[$bits(slice_param_t)-1:0] = slice_params(p, pics[p].slices[next_slice]);
          send_beats(K_SLICE, bits, SLICE_PARAM_BEATS);
          next_slice++;
        end
        send(K_CTU, CU_PAYLOAD_W'(pack(r.values, '{4, 8, 8, 16, 16, 16, 9, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1})));
      end else if (r.kind == "pu") begin
        send(K_DATA, CU_PAYLOAD_W'(pack(r.values, '{6, 6, 3, 2, 3, 2, 6, 6, 7, 7, 1, 3, 2, 4, 4, 16, 16, 16, 16,
                                                    1, 1, 1})));
      end else if (r.kind == "ctu_end") begin
        send(K_CTU_END, '0);
      end else if (r.kind == "pic_end") begin
        send(K_PIC_END, '0);
      end
    end
  endtask

  initial begin
    int expected_pics;
    cu_valid   = 1'b0;
    send_valid = 1'b0;
    cu         = '0;
    errors     = 0;
    cycles     = 0;
    pus_seen   = 0;
    edges_seen = 0;
    mf_seen    = 0;
    pic_ends   = 0;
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
    expected_pics = pics.size();
    $display("%s: %0d pictures, %0d PUs, %0d edge beats, %0d motion entries expected", clip, expected_pics,
             exp_pu_q.size(), exp_edge_q.size(), exp_mf_q.size());
    repeat (4) @(posedge i_clk);
    i_rst_n = 1'b1;
    @(posedge i_clk);
    run_pictures();
    wait (pic_ends == expected_pics);
    repeat (400) @(posedge i_clk);
    $display("%0d PUs, %0d edge beats, %0d motion entries, %0d cycles", pus_seen, edges_seen, mf_seen, cycles);
    if (errors == 0 && expected_pics != 0 && exp_pu_q.size() == 0 && exp_edge_q.size() == 0 && exp_mf_q.size() == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches, %0d PUs, %0d edge beats and %0d entries not seen", errors, exp_pu_q.size(),
             exp_edge_q.size(), exp_mf_q.size());
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
