module tb_nv_mvd;

  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;
  // CTU framing on three streams, allowed on top of 16 cycles a PU
  localparam int unsigned FIXED_CYCLES = 32;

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

  int     errors;
  longint cycles;
  string  test_name;

  // expected records, in order per stream
  mv_pu_t         exp_pu_q[$];
  logic [127:0]   exp_edge_q[$];
  mf_entry_t      exp_mf_q[$];
  int             pus_seen;
  int             edges_seen;
  int             mf_seen;
  int             pic_ends;
  int             pics_expected;
  int             aborts;

  // collocated motion field: 16-byte entries, 4 per 64-byte row of the 64-wide picture
  localparam longint MF_BASE = 64'h0000_1000;
  mf_entry_t col_field [4][4];
  logic      tmvp_test;
  logic      wm_test;
  logic      prefetch_error_test;
  logic      drop_test;
  logic      third_test;
  job_t      third_next;

  typedef struct {
    longint addr;
    int     beats;
    int     sent;
    longint due;
    logic   error;
  } mf_read_t;

  mf_read_t mf_q[$];
  int       mf_reads;

  always_ff @(posedge i_clk) begin
    mf_req_ready <= i_rst_n && $urandom_range(99) < 75;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && mf_req_valid && mf_req_ready) begin
      mf_read_t r;
      r.addr  = longint'(mf_req.addr);
      r.beats = int'(mf_req.len) + 1;
      r.sent  = 0;
      r.due   = cycles + longint'($urandom_range(120, 20));
      // the second row of the next CTB's prefetch in col_prefetch
      r.error = (wm_test && mf_reads == 3) || (prefetch_error_test && mf_reads == 5);
      mf_q.push_back(r);
      mf_reads++;
      if ((wm_test || drop_test || (third_test && wm.job == 4'd5)) && wm.mf_rows < 13'd64) begin
        $error("collocated read with the watermark at %0d rows", wm.mf_rows);
        errors++;
      end
      if (third_test && wm.job != 4'd5 && wm.job != mf_req.job) begin
        $error("collocated read while the watermark names job %0d", wm.job);
        errors++;
      end
      if (!tmvp_test) begin
        $error("collocated read without temporal prediction");
        errors++;
      end
      if (mf_q.size() > int'(CREDITS_MOTION)) begin
        $error("%0d collocated reads outstanding", mf_q.size());
        errors++;
      end
    end
  end

  always @(posedge i_clk) begin
    mf_data_valid <= 1'b0;
    if (i_rst_n && mf_q.size() != 0 && mf_q[0].due <= cycles) begin
      mem_rd_data_t beat;
      beat = '0;
      for (int half = 0; half < 2; half++) begin
        longint entry_addr;
        int     x16;
        int     y16;
        entry_addr = mf_q[0].addr + longint'(32 * mf_q[0].sent + 16 * half) - MF_BASE;
        x16 = int'((entry_addr % 64) / 16);
        y16 = int'(entry_addr / 64);
        if (y16 < 4) begin
          beat.data[128*half +: $bits(mf_entry_t)] = col_field[y16][x16];
        end
      end
      if (mf_q[0].error) begin
        beat.data  = '0;
        beat.error = 1'b1;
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

  // the collocated picture may still be in flight under a climbing motion-field watermark, in the col_third
  // tests after 1500 cycles of a watermark of job 7, which is written ahead of it

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(wm_test || drop_test || third_test)) begin
      wm <= '0;
    end else if (third_test && cycles < 1500) begin
      wm.active  <= 1'b1;
      wm.job     <= 4'd7;
      wm.mf_rows <= '1;
    end else if (third_test && cycles == 1500) begin
      wm.job     <= third_next;
      wm.mf_rows <= third_next == 4'd5 ? '0 : '1;
    end else if (third_test && third_next != 4'd5) begin
      wm.active <= 1'b1;
    end else begin
      wm.active <= 1'b1;
      wm.job    <= 4'd5;
      if (cycles % 4 == 0 && wm.mf_rows < 13'd64) begin
        wm.mf_rows <= wm.mf_rows + 1'b1;
      end
    end
  end

  // outputs always ready in the throughput test
  logic full_rate;

  always_ff @(posedge i_clk) begin
    mv_ready   <= i_rst_n && (full_rate || $urandom_range(99) < 70);
    edge_ready <= i_rst_n && (full_rate || $urandom_range(99) < 70);
    mf_ready   <= i_rst_n && (full_rate || $urandom_range(99) < 70);
  end

  // cycle of every CTU_END on each stream, and of every PU with its place in the CTB
  longint mv_end_cycles[$];
  longint edge_end_cycles[$];
  longint mf_end_cycles[$];
  longint pu_cycles[$];
  logic   pu_first[$];
  logic   ctb_open;
  // framing of the mv, edge and mf streams: K_CTU opens a CTU, K_CTU_END or K_ABORT closes it
  logic   [2:0] frame_open = '0;

  function automatic void frame(input int stream, input rec_kind_e kind);
    string names[3] = '{"mv", "edge", "mf"};
    if (kind == K_CTU) begin
      if (frame_open[stream]) begin
        $error("%s stream: K_CTU while a CTU is open", names[stream]);
        errors++;
      end
      frame_open[stream] = 1'b1;
    end else if (kind == K_CTU_END || kind == K_ABORT) begin
      if (!frame_open[stream]) begin
        $error("%s stream: %s with no CTU open", names[stream], kind.name());
        errors++;
      end
      frame_open[stream] = 1'b0;
    end
  endfunction

  always @(posedge i_clk) begin
    if (mv_valid && mv_ready) begin
      frame(0, mv.kind);
    end
    if (edge_valid && edge_ready) begin
      frame(1, edge_rec.kind);
    end
    if (mf_valid && mf_ready) begin
      frame(2, mf.kind);
    end
    if (mv_valid && mv_ready && mv.kind == K_CTU_END) begin
      mv_end_cycles.push_back(cycles);
    end
    if (edge_valid && edge_ready && edge_rec.kind == K_CTU_END) begin
      edge_end_cycles.push_back(cycles);
    end
    if (mf_valid && mf_ready && mf.kind == K_CTU_END) begin
      mf_end_cycles.push_back(cycles);
    end
    if (mv_valid && mv_ready && mv.kind == K_CTU) begin
      ctb_open = 1'b1;
    end
    if (mv_valid && mv_ready && mv.kind == K_DATA) begin
      pu_cycles.push_back(cycles);
      pu_first.push_back(ctb_open);
      ctb_open = 1'b0;
    end
  end

  function automatic string pu_text(input mv_pu_t p);
    return $sformatf("%0d,%0d %0dx%0d L0 %0d idx %0d slot %0d (%0d,%0d) L1 %0d idx %0d slot %0d (%0d,%0d)",
                     p.x, p.y, p.w, p.h, p.pred_l0, p.ref_idx_l0, p.ref_l0.slot, p.mv_l0.x, p.mv_l0.y,
                     p.pred_l1, p.ref_idx_l1, p.ref_l1.slot, p.mv_l1.x, p.mv_l1.y);
  endfunction

  always @(posedge i_clk) begin
    cycles <= cycles + 1;
    if (cycles > longint'(WATCHDOG)) begin
      $error("watchdog: %0d cycles, %0d PUs, %0d edge beats, %0d motion entries seen", cycles, pus_seen,
             edges_seen, mf_seen);
      $display("TEST FAILED");
      $finish;
    end
    if (mv_valid && mv_ready && mv.kind == K_ABORT) begin
      aborts++;
    end
    if (edge_valid && edge_ready && edge_rec.kind == K_ABORT) begin
      aborts++;
    end
    if (mf_valid && mf_ready && mf.kind == K_ABORT) begin
      aborts++;
    end
    if (mv_valid && mv_ready && mv.kind == K_PIC_END) begin
      pic_ends++;
    end
    if (edge_valid && edge_ready && edge_rec.kind == K_PIC_END) begin
      pic_ends++;
    end
    if (mf_valid && mf_ready && mf.kind == K_PIC_END) begin
      pic_ends++;
    end
    if (mv_valid && mv_ready && mv.kind == K_DATA) begin
      mv_pu_t got;
      got = mv_pu_t'(mv.payload[$bits(mv_pu_t)-1:0]);
      if (exp_pu_q.size() == 0) begin
        $error("unexpected PU %s", pu_text(got));
        errors++;
      end else begin
        mv_pu_t want;
        want = exp_pu_q.pop_front();
        if (got != want) begin
          $error("PU %0d: got %s", pus_seen, pu_text(got));
          $display("        expected %s", pu_text(want));
          errors++;
        end
      end
      pus_seen++;
    end
    if (edge_valid && edge_ready && edge_rec.kind == K_DATA) begin
      if (exp_edge_q.size() != 0) begin
        logic [127:0] want;
        want = exp_edge_q.pop_front();
        if (edge_rec.payload[127:0] != want) begin
          $error("edge beat %0d (%s): got %h, expected %h", edges_seen, edge_rec.beat_kind.name(),
                 edge_rec.payload[127:0], want);
          errors++;
        end
      end
      edges_seen++;
    end
    if (mf_valid && mf_ready && mf.kind == K_DATA) begin
      if (exp_mf_q.size() != 0) begin
        mf_entry_t got;
        mf_entry_t want;
        got  = mf_entry_t'(mf.payload[$bits(mf_entry_t)-1:0]);
        want = exp_mf_q.pop_front();
        if (got != want) begin
          $error("motion entry %0d: got %h, expected %h", mf_seen, got, want);
          errors++;
        end
      end
      mf_seen++;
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

  task automatic send_params(input pic_param_t pic, input slice_param_t slice);
    logic [PIC_PARAM_BEATS*64-1:0]   pic_bits;
    logic [SLICE_PARAM_BEATS*64-1:0] slice_bits;
    param_beat_t beat;
    pic_bits   = '0;
    slice_bits = '0;
    pic_bits[$bits(pic_param_t)-1:0]     = pic;
    slice_bits[$bits(slice_param_t)-1:0] = slice;
    for (int i = 0; i < int'(PIC_PARAM_BEATS); i++) begin
      beat = '{aux: AUX_ENTRY, index: PARAM_IDX_W'(i), word: pic_bits[64*i +: 64]};
      send(K_PIC, CU_PAYLOAD_W'(beat));
    end
    for (int i = 0; i < int'(SLICE_PARAM_BEATS); i++) begin
      beat = '{aux: AUX_ENTRY, index: PARAM_IDX_W'(i), word: slice_bits[64*i +: 64]};
      send(K_SLICE, CU_PAYLOAD_W'(beat));
    end
  endtask

  task automatic ctu(input int ctb_x, input logic left, input logic concealed, input int ctb_y = 0,
                     input logic up = 1'b0);
    ctu_info_t info;
    info = '0;
    info.ctb_x      = CTB_X_W'(ctb_x);
    info.ctb_y      = CTB_Y_W'(ctb_y);
    info.addr_rs    = CTB_ADDR_W'(ctb_x);
    info.avail_left = left;
    info.avail_up   = up;
    info.concealed  = concealed;
    send(K_CTU, CU_PAYLOAD_W'(info));
  endtask

  // a coding unit with one PU; AMVP on list 0 or merge
  task automatic pu(input int cu_x, input int cu_y, input int log2_cb, input pred_mode_e mode, input part_mode_e part,
                    input int part_idx, input int x, input int y, input int w, input int h, input logic merge,
                    input int merge_idx, input int ref_idx, input int mvd_x, input int mvd_y, input logic mvp,
                    input logic last);
    cu_pu_t p;
    p = '0;
    p.cu_x       = 6'(cu_x);
    p.cu_y       = 6'(cu_y);
    p.log2_cb    = 3'(log2_cb);
    p.pred_mode  = mode;
    p.part_mode  = part;
    p.part_idx   = 2'(part_idx);
    p.pu_x       = 6'(x);
    p.pu_y       = 6'(y);
    p.pu_w       = 7'(w);
    p.pu_h       = 7'(h);
    p.merge_flag = merge;
    p.merge_idx  = 3'(merge_idx);
    p.inter_dir  = merge || mode == PRED_INTRA ? 2'd0 : 2'd1;
    p.ref_idx_l0 = REF_IDX_W'(ref_idx);
    p.mvd_l0.x   = MV_W'(mvd_x);
    p.mvd_l0.y   = MV_W'(mvd_y);
    p.mvp_l0     = mvp;
    p.last_in_cu = last;
    send(K_DATA, CU_PAYLOAD_W'(p));
  endtask

  function automatic mv_pu_t want_l0(input int x, input int y, input int w, input int h, input int ref_idx,
                                      input int slot, input int mv_x, input int mv_y, input logic last);
    mv_pu_t p;
    p = '0;
    p.x          = 6'(x);
    p.y          = 6'(y);
    p.w          = 7'(w);
    p.h          = 7'(h);
    p.pred_l0    = 1'b1;
    p.ref_idx_l0 = REF_IDX_W'(ref_idx);
    p.ref_l0     = '{grey: 1'b0, slot: SLOT_W'(slot)};
    p.mv_l0.x    = MV_W'(mv_x);
    p.mv_l0.y    = MV_W'(mv_y);
    p.last_in_cu = last;
    return p;
  endfunction

  function automatic mf_entry_t want_mf(input logic inter, input int poc_diff, input int mv_x, input int mv_y);
    mf_entry_t e;
    e = '0;
    if (inter) begin
      e.pred_l0     = 1'b1;
      e.poc_diff_l0 = 8'(poc_diff);
      e.mv_l0.x     = MV_W'(mv_x);
      e.mv_l0.y     = MV_W'(mv_y);
    end
    return e;
  endfunction

  // segment bits of one 8x8-grid edge: segments first to last
  function automatic logic [127:0] segs(input int c, input int first, input int last);
    logic [127:0] bits;
    bits = '0;
    for (int s = first; s <= last; s++) begin
      bits[16 * c + s] = 1'b1;
    end
    return bits;
  endfunction

  function automatic mv_pu_t want_pu(input int x, input int y, input int w, input int h, input logic l0,
                                      input int idx0, input int slot0, input int x0, input int y0, input logic l1,
                                      input int idx1, input int slot1, input int x1, input int y1);
    mv_pu_t p;
    p = '0;
    p.x          = 6'(x);
    p.y          = 6'(y);
    p.w          = 7'(w);
    p.h          = 7'(h);
    p.pred_l0    = l0;
    p.pred_l1    = l1;
    if (l0) begin
      p.ref_idx_l0 = REF_IDX_W'(idx0);
      p.ref_l0     = '{grey: 1'b0, slot: SLOT_W'(slot0)};
      p.mv_l0.x    = MV_W'(x0);
      p.mv_l0.y    = MV_W'(y0);
    end
    if (l1) begin
      p.ref_idx_l1 = REF_IDX_W'(idx1);
      p.ref_l1     = '{grey: 1'b0, slot: SLOT_W'(slot1)};
      p.mv_l1.x    = MV_W'(x1);
      p.mv_l1.y    = MV_W'(y1);
    end
    p.last_in_cu = 1'b1;
    return p;
  endfunction

  function automatic mf_entry_t col_entry(input logic l0, input int x0, input int y0, input int diff0, input logic l1,
                                          input int x1, input int y1, input int diff1);
    mf_entry_t e;
    e = '0;
    e.pred_l0     = l0;
    e.pred_l1     = l1;
    e.mv_l0.x     = MV_W'(x0);
    e.mv_l0.y     = MV_W'(y0);
    e.mv_l1.x     = MV_W'(x1);
    e.mv_l1.y     = MV_W'(y1);
    e.poc_diff_l0 = 8'(diff0);
    e.poc_diff_l1 = 8'(diff1);
    return e;
  endfunction

  // hand-worked B-slice picture with temporal candidates: current POC 8, slots 0 POC 4, 1 POC 16, 2 POC 0;
  // list 0 = {slot 0, slot 2}, list 1 = {slot 1, slot 0}; the collocated picture is list 1 index 0 (slot 1)
  task automatic run_b_slice();
    pic_param_t   pic;
    slice_param_t slice;
    tmvp_test = 1'b1;
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        col_field[y][x] = '0;
      end
    end
    col_field[1][1] = col_entry(1'b1, 16, -8, 8, 1'b0, 0, 0, 0);
    col_field[0][1] = col_entry(1'b0, 0, 0, 0, 1'b1, -4, 12, -8);
    col_field[0][3] = col_entry(1'b1, 20, 4, 8, 1'b1, -12, -20, -8);
    pic = '0;
    pic.job                       = 4'd2;
    pic.poc                       = 32'd8;
    pic.width                     = X_W'(64);
    pic.height                    = Y_W'(64);
    pic.log2_ctb                  = 3'd6;
    pic.log2_parallel_merge_level = 3'd2;
    pic.temporal_mvp_enabled      = 1'b1;
    pic.refs[0].valid             = 1'b1;
    pic.refs[0].poc               = 32'd4;
    pic.refs[1].valid             = 1'b1;
    pic.refs[1].poc               = 32'd16;
    pic.refs[1].mf_base           = addr_t'(MF_BASE);
    pic.refs[1].in_flight         = wm_test;
    pic.refs[1].job               = 4'd5;
    pic.refs[2].valid             = 1'b1;
    pic.refs[2].poc               = 32'd0;
    slice = '0;
    slice.slice_type           = SLICE_B;
    slice.temporal_mvp_enabled = 1'b1;
    slice.collocated_from_l0   = 1'b0;
    slice.collocated_ref_idx   = '0;
    slice.max_num_merge_cand   = 3'd5;
    slice.num_ref_idx_l0       = 5'd2;
    slice.num_ref_idx_l1       = 5'd2;
    slice.list0[0]             = '{grey: 1'b0, slot: 4'd0};
    slice.list0[1]             = '{grey: 1'b0, slot: 4'd2};
    slice.list1[0]             = '{grey: 1'b0, slot: 4'd1};
    slice.list1[1]             = '{grey: 1'b0, slot: 4'd0};
    send_params(pic, slice);

    ctu(0, 1'b0, 1'b0);
    // 1: only the temporal candidate, from the bottom-right block (1,1), scaled 8 -> 4 and 8 -> -8
    pu(0, 0, 4, PRED_SKIP, PART_2NX2N, 0, 0, 0, 16, 16, 1'b1, 0, 0, 0, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_pu(0, 0, 16, 16, 1'b1, 0, 0, 8, -4, 1'b1, 0, 1, -16, 8));
    // 2: bottom right (2,1) is intra, so the centre (1,0); list {A1, Col, A1 x Col, Col x A1, zero}, index 3
    pu(16, 0, 4, PRED_SKIP, PART_2NX2N, 0, 16, 0, 16, 16, 1'b1, 3, 0, 0, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_pu(16, 0, 16, 16, 1'b1, 0, 0, 2, -6, 1'b1, 0, 1, -16, 8));
    // 3: 8x4 blocks of a 2NxN CU lose list 1
    begin
      cu_pu_t p;
      p = '0;
      p.cu_x = 6'd32; p.log2_cb = 3'd3; p.pred_mode = PRED_INTER; p.part_mode = PART_2NXN;
      p.pu_x = 6'd32; p.pu_w = 7'd8; p.pu_h = 7'd4; p.merge_flag = 1'b1; p.merge_idx = 3'd0;
      send(K_DATA, CU_PAYLOAD_W'(p));
      exp_pu_q.push_back(want_pu(32, 0, 8, 4, 1'b1, 0, 0, 2, -6, 1'b0, 0, 0, 0, 0));
      exp_pu_q[$].last_in_cu = 1'b0;
      p.part_idx = 2'd1; p.pu_y = 6'd4; p.merge_idx = 3'd1; p.last_in_cu = 1'b1;
      send(K_DATA, CU_PAYLOAD_W'(p));
      exp_pu_q.push_back(want_pu(32, 4, 8, 4, 1'b1, 0, 0, 0, 0, 1'b0, 0, 0, 0, 0));
    end
    // 4: AMVP on list 1 to POC 4: A1 by its list 0, then the temporal (3,0) from list 0, scaled 8 -> 4
    begin
      cu_pu_t p;
      p = '0;
      p.cu_x = 6'd40; p.log2_cb = 3'd3; p.pred_mode = PRED_INTER; p.part_mode = PART_2NX2N;
      p.pu_x = 6'd40; p.pu_w = 7'd8; p.pu_h = 7'd8; p.inter_dir = 2'd2; p.ref_idx_l1 = 4'd1;
      p.mvd_l1.x = 16'sd1; p.mvd_l1.y = -16'sd1; p.mvp_l1 = 1'b1; p.last_in_cu = 1'b1;
      send(K_DATA, CU_PAYLOAD_W'(p));
      exp_pu_q.push_back(want_pu(40, 0, 8, 8, 1'b0, 0, 0, 0, 0, 1'b1, 1, 0, 11, 1));
    end
    send(K_CTU_END, '0);
    exp_mf_q.push_back(col_entry(1'b1, 8, -4, 4, 1'b1, -16, 8, -8));
    exp_mf_q.push_back(col_entry(1'b1, 2, -6, 4, 1'b1, -16, 8, -8));
    send(K_PIC_END, '0);
  endtask

  // hand-worked 48x64 P picture of 32x32 CTBs: a partial CTB, an aborted CTB and its concealed replacement;
  // POC 10, list 0 = {slot 0 POC 8, slot 1 POC 4}
  task automatic run_ctb32();
    pic_param_t   pic;
    slice_param_t slice;
    pic = '0;
    pic.job                       = 4'd1;
    pic.poc                       = 32'd10;
    pic.width                     = X_W'(48);
    pic.height                    = Y_W'(64);
    pic.log2_ctb                  = 3'd5;
    pic.log2_parallel_merge_level = 3'd2;
    pic.refs[0].valid             = 1'b1;
    pic.refs[0].poc               = 32'd8;
    pic.refs[1].valid             = 1'b1;
    pic.refs[1].poc               = 32'd4;
    pic.conceal_slot              = 4'd1;
    slice = '0;
    slice.slice_type           = SLICE_P;
    slice.max_num_merge_cand   = 3'd5;
    slice.num_ref_idx_l0       = 5'd2;
    slice.list0[0]             = '{grey: 1'b0, slot: 4'd0};
    slice.list0[1]             = '{grey: 1'b0, slot: 4'd1};
    send_params(pic, slice);

    ctu(0, 1'b0, 1'b0);
    pu(0, 0, 5, PRED_INTER, PART_2NX2N, 0, 0, 0, 32, 32, 1'b0, 0, 0, 4, 4, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(0, 0, 32, 32, 0, 0, 4, 4, 1'b1));
    send(K_CTU_END, '0);
    for (int n = 0; n < 4; n++) begin
      exp_edge_q.push_back('0);
      exp_mf_q.push_back(want_mf(1, 2, 4, 4));
    end

    // the CTB is 16 samples wide in the picture
    ctu(1, 1'b1, 1'b0);
    // merge {A1 through the column buffer}; A0 is pruned against it
    pu(0, 0, 4, PRED_SKIP, PART_2NX2N, 0, 0, 0, 16, 16, 1'b1, 0, 0, 0, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(0, 0, 16, 16, 0, 0, 4, 4, 1'b1));
    // B0 lies outside the picture; A1 scaled from distance 2 to 6
    pu(0, 16, 4, PRED_INTER, PART_2NX2N, 0, 0, 16, 16, 16, 1'b0, 0, 1, 0, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(0, 16, 16, 16, 1, 1, 12, 12, 1'b1));
    send(K_CTU_END, '0);
    exp_edge_q.push_back(segs(0, 0, 7));
    exp_edge_q.push_back(segs(0, 4, 7));
    exp_edge_q.push_back(segs(2, 0, 3));
    exp_edge_q.push_back(segs(2, 0, 3));
    exp_mf_q.push_back(want_mf(1, 2, 4, 4));
    exp_mf_q.push_back(want_mf(1, 6, 12, 12));

    // an aborted CTB: its PU goes out, nothing of it is stored, then it comes again concealed
    ctu(0, 1'b0, 1'b0, 1, 1'b1);
    // no left, so A takes B1 from the line and B is B1 scaled by one: {(4,4), 0}
    pu(0, 0, 5, PRED_INTER, PART_2NX2N, 0, 0, 0, 32, 32, 1'b0, 0, 0, 1, 1, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(0, 0, 32, 32, 0, 0, 5, 5, 1'b1));
    send(K_ABORT, '0);
    ctu(0, 1'b0, 1'b1, 1, 1'b1);
    begin
      cu_pu_t p;
      mv_pu_t want;
      p = '0;
      p.log2_cb    = 3'd5;
      p.pred_mode  = PRED_INTER;
      p.pu_w       = 7'd32;
      p.pu_h       = 7'd32;
      p.inter_dir  = 2'd1;
      p.last_in_cu = 1'b1;
      send(K_DATA, CU_PAYLOAD_W'(p));
      want = '0;
      want.w          = 7'd32;
      want.h          = 7'd32;
      want.pred_l0    = 1'b1;
      want.ref_l0     = '{grey: 1'b0, slot: 4'd1};
      want.last_in_cu = 1'b1;
      exp_pu_q.push_back(want);
    end
    send(K_CTU_END, '0);
    for (int n = 0; n < 4; n++) begin
      exp_edge_q.push_back('0);
      exp_mf_q.push_back('0);
    end
    send(K_PIC_END, '0);
  endtask

  // hand-worked P-slice picture: current POC 10, list 0 = {slot 0 POC 8, slot 1 POC 4}
  task automatic run_p_slice();
    pic_param_t   pic;
    slice_param_t slice;
    pic = '0;
    pic.job                       = 4'd1;
    pic.poc                       = 32'd10;
    pic.width                     = X_W'(192);
    pic.height                    = Y_W'(64);
    pic.log2_ctb                  = 3'd6;
    pic.log2_parallel_merge_level = 3'd2;
    pic.refs[0].valid             = 1'b1;
    pic.refs[0].poc               = 32'd8;
    pic.refs[1].valid             = 1'b1;
    pic.refs[1].poc               = 32'd4;
    pic.conceal_slot              = 4'd1;
    slice = '0;
    slice.slice_type           = SLICE_P;
    slice.max_num_merge_cand   = 3'd5;
    slice.num_ref_idx_l0       = 5'd2;
    slice.list0[0]             = '{grey: 1'b0, slot: 4'd0};
    slice.list0[1]             = '{grey: 1'b0, slot: 4'd1};
    send_params(pic, slice);

    // CTU 0: no neighbours
    ctu(0, 1'b0, 1'b0);
    // A: AMVP with an empty candidate list, so the zero predictor
    pu(0, 0, 4, PRED_INTER, PART_2NX2N, 0, 0, 0, 16, 16, 1'b0, 0, 0, 5, -3, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(0, 0, 16, 16, 0, 0, 5, -3, 1'b1));
    // B: left neighbour A1 is A, same picture
    pu(16, 0, 4, PRED_INTER, PART_2NX2N, 0, 16, 0, 16, 16, 1'b0, 0, 0, 1, 1, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(16, 0, 16, 16, 0, 0, 6, -2, 1'b1));
    // C: merge list {B1 = A, B0 = B, zero ref 0, zero ref 1}, index 1
    pu(0, 16, 4, PRED_SKIP, PART_2NX2N, 0, 0, 16, 16, 16, 1'b1, 1, 0, 0, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(0, 16, 16, 16, 0, 0, 6, -2, 1'b1));
    // D: reference POC 4, left neighbour C scaled from distance 2 to 6: (6,-2) -> (18,-6)
    pu(16, 16, 4, PRED_INTER, PART_2NX2N, 0, 16, 16, 16, 16, 1'b0, 0, 1, 1, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(16, 16, 16, 16, 1, 1, 19, -6, 1'b1));
    // E: A1 is D (reference POC 4), scaled from 6 to 2: (19,-6) -> (6,-2)
    pu(32, 0, 5, PRED_INTER, PART_2NX2N, 0, 32, 0, 32, 32, 1'b0, 0, 0, -8, 12, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(32, 0, 32, 32, 0, 0, -2, 10, 1'b1));
    pu(0, 32, 5, PRED_INTRA, PART_2NX2N, 0, 0, 32, 32, 32, 1'b0, 0, 0, 0, 0, 1'b0, 1'b1);
    // F: no left candidate, so A takes B1 = E and B is E again, scaled by 1; duplicates leave {(-2,10), 0}
    pu(32, 32, 5, PRED_INTER, PART_2NX2N, 0, 32, 32, 32, 32, 1'b0, 0, 0, 100, 50, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(32, 32, 32, 32, 0, 0, 98, 60, 1'b1));
    send(K_CTU_END, '0);

    exp_edge_q.push_back(segs(2, 0, 7) | segs(4, 0, 15));
    exp_edge_q.push_back(segs(2, 4, 7) | segs(4, 0, 7));
    exp_edge_q.push_back(segs(2, 0, 7) | segs(4, 0, 15));
    exp_edge_q.push_back(segs(2, 4, 7) | segs(4, 8, 15));
    exp_mf_q.push_back(want_mf(1, 2, 5, -3));
    exp_mf_q.push_back(want_mf(1, 2, 6, -2));
    exp_mf_q.push_back(want_mf(1, 2, -2, 10));
    exp_mf_q.push_back(want_mf(1, 2, -2, 10));
    exp_mf_q.push_back(want_mf(1, 2, 6, -2));
    exp_mf_q.push_back(want_mf(1, 6, 19, -6));
    exp_mf_q.push_back(want_mf(1, 2, -2, 10));
    exp_mf_q.push_back(want_mf(1, 2, -2, 10));
    exp_mf_q.push_back(want_mf(0, 0, 0, 0));
    exp_mf_q.push_back(want_mf(0, 0, 0, 0));
    exp_mf_q.push_back(want_mf(1, 2, 98, 60));
    exp_mf_q.push_back(want_mf(1, 2, 98, 60));
    exp_mf_q.push_back(want_mf(0, 0, 0, 0));
    exp_mf_q.push_back(want_mf(0, 0, 0, 0));
    exp_mf_q.push_back(want_mf(1, 2, 98, 60));
    exp_mf_q.push_back(want_mf(1, 2, 98, 60));

    // CTU 1: left neighbour through the column buffer
    ctu(1, 1'b1, 1'b0);
    // G: merge {A1 = E (-2,10), A0 = F (98,60)}, index 1
    pu(0, 0, 5, PRED_SKIP, PART_2NX2N, 0, 0, 0, 32, 32, 1'b1, 1, 0, 0, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(0, 0, 32, 32, 0, 0, 98, 60, 1'b1));
    // H: merge {A1 = G, zero ref 0, zero ref 1}, index 2
    pu(32, 0, 5, PRED_SKIP, PART_2NX2N, 0, 32, 0, 32, 32, 1'b1, 2, 0, 0, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(32, 0, 32, 32, 1, 1, 0, 0, 1'b1));
    // I, Nx2N: PU 0 list {A1 = F (98,60), B2 = E (-2,10), zero ref 0}: B1 = G is pruned against A1 and B0 = G
    // against B1, which counts as available for the comparison although it was pruned; index 2
    pu(0, 32, 5, PRED_INTER, PART_NX2N, 0, 0, 32, 16, 32, 1'b1, 2, 0, 0, 0, 1'b0, 1'b0);
    exp_pu_q.push_back(want_l0(0, 32, 16, 32, 0, 0, 0, 0, 1'b0));
    // PU 1 has no A1; list {B1 = G, B0 = H (0,0) ref 1}, index 1
    pu(0, 32, 5, PRED_INTER, PART_NX2N, 1, 16, 32, 16, 32, 1'b1, 1, 0, 0, 0, 1'b0, 1'b1);
    exp_pu_q.push_back(want_l0(16, 32, 16, 32, 1, 1, 0, 0, 1'b1));
    pu(32, 32, 5, PRED_INTRA, PART_2NX2N, 0, 32, 32, 32, 32, 1'b0, 0, 0, 0, 0, 1'b0, 1'b1);
    send(K_CTU_END, '0);

    // vertical PB edges at x 0, 16 (rows 32..63) and 32; motion edges at x 0 against CTU 0, x 16 and x 32
    exp_edge_q.push_back(segs(0, 0, 15) | segs(2, 8, 15) | segs(4, 0, 15));
    exp_edge_q.push_back(segs(0, 0, 15) | segs(2, 8, 15) | segs(4, 0, 7));
    exp_edge_q.push_back(segs(4, 0, 15));
    exp_edge_q.push_back(segs(4, 0, 3) | segs(4, 4, 7));
    for (int row = 0; row < 4; row++) begin
      if (row < 2) begin
        exp_mf_q.push_back(want_mf(1, 2, 98, 60));
        exp_mf_q.push_back(want_mf(1, 2, 98, 60));
        exp_mf_q.push_back(want_mf(1, 6, 0, 0));
        exp_mf_q.push_back(want_mf(1, 6, 0, 0));
      end else begin
        exp_mf_q.push_back(want_mf(1, 2, 0, 0));
        exp_mf_q.push_back(want_mf(1, 6, 0, 0));
        exp_mf_q.push_back(want_mf(0, 0, 0, 0));
        exp_mf_q.push_back(want_mf(0, 0, 0, 0));
      end
    end

    // CTU 2: concealed, zero motion from the concealment slot, stored as intra
    ctu(2, 1'b1, 1'b1);
    begin
      cu_pu_t p;
      mv_pu_t want;
      p = '0;
      p.log2_cb    = 3'd6;
      p.pred_mode  = PRED_INTER;
      p.pu_w       = 7'd64;
      p.pu_h       = 7'd64;
      p.inter_dir  = 2'd1;
      p.last_in_cu = 1'b1;
      send(K_DATA, CU_PAYLOAD_W'(p));
      want = '0;
      want.w          = 7'd64;
      want.h          = 7'd64;
      want.pred_l0    = 1'b1;
      want.ref_l0     = '{grey: 1'b0, slot: 4'd1};
      want.last_in_cu = 1'b1;
      exp_pu_q.push_back(want);
    end
    send(K_CTU_END, '0);
    exp_edge_q.push_back('0);
    exp_edge_q.push_back('0);
    exp_edge_q.push_back('0);
    exp_edge_q.push_back('0);
    for (int n = 0; n < 16; n++) begin
      exp_mf_q.push_back('0);
    end
    send(K_PIC_END, '0);
  endtask

  // a picture concealed whole after a picture with temporal prediction: it brings no slice, so the slice held from
  // the picture before must not start collocated reads
  task automatic run_conceal_whole();
    pic_param_t pic;
    param_beat_t beat;
    logic [PIC_PARAM_BEATS*64-1:0] pic_bits;
    throughput_expect(2, 1'b0);
    throughput_picture(2, 1'b0);
    wait (pic_ends == 3);
    tmvp_test = 1'b0;
    pic = '0;
    pic.job                       = 4'd4;
    pic.poc                       = 32'd11;
    pic.width                     = X_W'(128);
    pic.height                    = Y_W'(64);
    pic.log2_ctb                  = 3'd6;
    pic.log2_parallel_merge_level = 3'd2;
    pic.temporal_mvp_enabled      = 1'b1;
    pic.refs[0].valid             = 1'b1;
    pic.refs[0].poc               = 32'd10;
    pic.refs[0].mf_base           = addr_t'(MF_BASE);
    pic.conceal_slot              = 4'd0;
    pic_bits = '0;
    pic_bits[$bits(pic_param_t)-1:0] = pic;
    for (int i = 0; i < int'(PIC_PARAM_BEATS); i++) begin
      beat = '{aux: AUX_ENTRY, index: PARAM_IDX_W'(i), word: pic_bits[64*i +: 64]};
      send(K_PIC, CU_PAYLOAD_W'(beat));
    end
    for (int c = 0; c < 2; c++) begin
      cu_pu_t p;
      mv_pu_t want;
      ctu(c, c > 0, 1'b1);
      p = '0;
      p.log2_cb    = 3'd6;
      p.pred_mode  = PRED_INTER;
      p.pu_w       = 7'd64;
      p.pu_h       = 7'd64;
      p.inter_dir  = 2'd1;
      p.last_in_cu = 1'b1;
      send(K_DATA, CU_PAYLOAD_W'(p));
      send(K_CTU_END, '0);
      want = '0;
      want.w          = 7'd64;
      want.h          = 7'd64;
      want.pred_l0    = 1'b1;
      want.ref_l0     = '{grey: 1'b0, slot: 4'd0};
      want.last_in_cu = 1'b1;
      exp_pu_q.push_back(want);
      for (int n = 0; n < 4; n++) begin
        exp_edge_q.push_back('0);
      end
      for (int n = 0; n < 16; n++) begin
        exp_mf_q.push_back('0);
      end
    end
    send(K_PIC_END, '0);
  endtask

  // CTBs of AMVP PUs with a zero difference: the first PU of the picture has (4, 0), and every later one
  // takes it from its left or upper neighbour, which is often the PU just before it
  task automatic amvp_params(input int width, input int height, input logic in_flight);
    pic_param_t   pic;
    slice_param_t slice;
    pic = '0;
    pic.job                       = 4'd3;
    pic.poc                       = 32'd10;
    pic.width                     = X_W'(width);
    pic.height                    = Y_W'(height);
    pic.log2_ctb                  = 3'd6;
    pic.log2_parallel_merge_level = 3'd2;
    pic.temporal_mvp_enabled      = 1'b1;
    pic.refs[0].valid             = 1'b1;
    pic.refs[0].poc               = 32'd8;
    pic.refs[0].mf_base           = addr_t'(MF_BASE);
    pic.refs[0].in_flight         = in_flight;
    pic.refs[0].job               = 4'd5;
    slice = '0;
    slice.slice_type           = SLICE_P;
    slice.max_num_merge_cand   = 3'd5;
    slice.num_ref_idx_l0       = 5'd1;
    slice.temporal_mvp_enabled = 1'b1;
    slice.list0[0]             = '{grey: 1'b0, slot: 4'd0};
    send_params(pic, slice);
  endtask

  task automatic throughput_picture(input int ctbs, input logic small_pus);
    amvp_params(64 * ctbs, 64, 1'b0);
    for (int c = 0; c < ctbs; c++) begin
      amvp_ctb(c, small_pus, c == 0);
    end
    send(K_PIC_END, '0);
  endtask

  // one CTB in the first CTB row of such a picture; the first CTB of the picture sends the vector
  task automatic amvp_ctb(input int c, input logic small_pus, input logic first);
    ctu(c, c > 0, 1'b0);
    for (int z = 0; z < (small_pus ? 64 : 16); z++) begin
      int size;
      int x;
      int y;
      size = small_pus ? 8 : 16;
      x = 0;
      y = 0;
      // z-scan position of CU z
      for (int b = 0; b < 3; b++) begin
        x += ((z >> (2 * b)) & 1) * (size << b);
        y += ((z >> (2 * b + 1)) & 1) * (size << b);
      end
      if (small_pus || z < 4) begin
        for (int part = 0; part < 2; part++) begin
          int mvd_x;
          mvd_x = first && z == 0 && part == 0 ? 4 : 0;
          pu(x, y, small_pus ? 3 : 4, PRED_INTER, PART_2NXN, part, x, y + part * size / 2, size, size / 2, 1'b0, 0, 0,
             mvd_x, 0, 1'b0, part == 1);
          exp_pu_q.push_back(want_l0(x, y + part * size / 2, size, size / 2, 0, 0, 4, 0, part == 1));
        end
      end else begin
        pu(x, y, 4, PRED_INTER, PART_2NX2N, 0, x, y, size, size, 1'b0, 0, 0, 0, 0, 1'b0, 1'b1);
        exp_pu_q.push_back(want_l0(x, y, size, size, 0, 0, 4, 0, 1'b1));
      end
    end
    send(K_CTU_END, '0);
  endtask

  // two CTBs of a 128x128 picture whose collocated picture is in flight: the prefetch guessed for CTB (0, 1)
  // waits for a watermark that stops at 64 rows, and the next picture's CTB must drop it
  task automatic run_col_drop();
    amvp_params(128, 128, 1'b1);
    amvp_ctb(0, 1'b0, 1'b1);
    amvp_ctb(1, 1'b0, 1'b0);
    send(K_PIC_END, '0);
    amvp_params(64, 64, 1'b0);
    amvp_ctb(0, 1'b0, 1'b1);
    send(K_PIC_END, '0);
  endtask

  // every PU has the same motion, so only prediction-block edges are set
  task automatic throughput_expect(input int ctbs, input logic small_pus);
    for (int c = 0; c < ctbs; c++) begin
      logic [127:0] v_pu;
      logic [127:0] h_pu;
      v_pu = '0;
      h_pu = '0;
      for (int e = 0; e < 8; e++) begin
        if (small_pus || e % 2 == 0) begin
          if (e > 0 || c > 0) begin
            v_pu |= segs(e, 0, 15);
          end
          if (e > 0) begin
            h_pu |= segs(e, 0, 15);
          end
        end
      end
      if (!small_pus) begin
        h_pu |= segs(1, 0, 7) | segs(3, 0, 7);
      end
      exp_edge_q.push_back(v_pu);
      exp_edge_q.push_back('0);
      exp_edge_q.push_back(h_pu);
      exp_edge_q.push_back('0);
      for (int n = 0; n < 16; n++) begin
        exp_mf_q.push_back(want_mf(1'b1, 2, 4, 0));
      end
    end
  endtask

  // steady state: from the first CTB's last CTU_END on any stream to the last CTB's
  function automatic longint ctb_end(input int ctb);
    longint last;
    last = mv_end_cycles[ctb];
    if (edge_end_cycles[ctb] > last) begin
      last = edge_end_cycles[ctb];
    end
    if (mf_end_cycles[ctb] > last) begin
      last = mf_end_cycles[ctb];
    end
    return last;
  endfunction

  function automatic longint per_ctb(input int first, input int last);
    return (ctb_end(last) - ctb_end(first)) / longint'(last - first);
  endfunction

  // the longest gap between two PUs of one CTB, and before the first PU of a CTB that is not the picture's first
  function automatic longint pu_gap(input int first_pu, input int last_pu, input logic opening);
    longint gap;
    gap = 0;
    for (int n = first_pu + 1; n <= last_pu; n++) begin
      if (pu_first[n] == opening && pu_cycles[n] - pu_cycles[n - 1] > gap) begin
        gap = pu_cycles[n] - pu_cycles[n - 1];
      end
    end
    return gap;
  endfunction

  initial begin
    cu_valid   = 1'b0;
    send_valid = 1'b0;
    cu         = '0;
    errors     = 0;
    cycles     = 0;
    pus_seen   = 0;
    edges_seen = 0;
    mf_seen    = 0;
    pic_ends   = 0;
    aborts     = 0;
    ctb_open   = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "p_slice";
    end
    repeat (4) @(posedge i_clk);
    i_rst_n = 1'b1;
    @(posedge i_clk);
    tmvp_test  = 1'b0;
    full_rate  = 1'b0;
    mf_reads   = 0;
    wm_test    = test_name == "col_wm_error";
    prefetch_error_test = test_name == "col_prefetch";
    drop_test           = test_name == "col_drop";
    third_test          = test_name == "col_third" || test_name == "col_own";
    third_next          = test_name == "col_own" ? 4'd3 : 4'd5;
    if (test_name == "b_slice" || test_name == "col_wm_error") begin
      run_b_slice();
    end else if (test_name == "ctb32") begin
      run_ctb32();
    end else if (test_name == "throughput") begin
      tmvp_test = 1'b1;
      full_rate = 1'b1;
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          col_field[y][x] = '0;
        end
      end
      throughput_expect(6, 1'b1);
      throughput_expect(6, 1'b0);
      throughput_picture(6, 1'b1);
      throughput_picture(6, 1'b0);
    end else if (test_name == "col_drop") begin
      tmvp_test = 1'b1;
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          col_field[y][x] = '0;
        end
      end
      throughput_expect(2, 1'b0);
      throughput_expect(1, 1'b0);
      run_col_drop();
    end else if (third_test) begin
      tmvp_test = 1'b1;
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          col_field[y][x] = '0;
        end
      end
      throughput_expect(2, 1'b0);
      amvp_params(128, 64, 1'b1);
      amvp_ctb(0, 1'b0, 1'b1);
      amvp_ctb(1, 1'b0, 1'b0);
      send(K_PIC_END, '0);
    end else if (test_name == "conceal_whole") begin
      tmvp_test = 1'b1;
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          col_field[y][x] = '0;
        end
      end
      run_conceal_whole();
    end else if (test_name == "col_prefetch") begin
      tmvp_test = 1'b1;
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          col_field[y][x] = '0;
        end
      end
      throughput_expect(2, 1'b0);
      throughput_picture(2, 1'b0);
    end else begin
      run_p_slice();
    end
    // the count is set apart, as Verilator writes a string compared inside a wait into C++ without escapes
    pics_expected = test_name == "throughput" || test_name == "col_drop" || test_name == "conceal_whole" ? 6 : 3;
    wait (pic_ends == pics_expected);
    repeat (50) @(posedge i_clk);
    if (test_name == "throughput") begin
      longint small_ctb;
      longint large_ctb;
      longint inside_gap;
      longint ctb_gap;
      small_ctb  = per_ctb(0, 5);
      large_ctb  = per_ctb(6, 11);
      inside_gap = pu_gap(0, 6 * 128 - 1, 1'b0);
      ctb_gap    = pu_gap(0, 6 * 128 - 1, 1'b1);
      if (pu_gap(6 * 128, 6 * 128 + 6 * 20 - 1, 1'b0) > inside_gap) begin
        inside_gap = pu_gap(6 * 128, 6 * 128 + 6 * 20 - 1, 1'b0);
      end
      if (pu_gap(6 * 128, 6 * 128 + 6 * 20 - 1, 1'b1) > ctb_gap) begin
        ctb_gap = pu_gap(6 * 128, 6 * 128 + 6 * 20 - 1, 1'b1);
      end
      $display("throughput: %0d cycles per CTB of 128 8x4 PUs (limit %0d), %0d cycles per CTB of 20 PUs (limit %0d)",
               small_ctb, 128 * 16 + FIXED_CYCLES, large_ctb, 20 * 16 + FIXED_CYCLES);
      $display("throughput: PUs of one CTB at most %0d cycles apart (limit 16), first PU of a CTB at most %0d after the last of the CTB before (limit %0d)",
               inside_gap, ctb_gap, 16 + FIXED_CYCLES);
      if (small_ctb > 128 * 16 + FIXED_CYCLES || large_ctb > 20 * 16 + FIXED_CYCLES) begin
        $error("a CTB takes more than 16 cycles a PU and %0d more", FIXED_CYCLES);
        errors++;
      end
      if (inside_gap > 16 || ctb_gap > 16 + FIXED_CYCLES) begin
        $error("idle cycles between PUs");
        errors++;
      end
      if (mv_end_cycles.size() != 12 || edge_end_cycles.size() != 12 || mf_end_cycles.size() != 12) begin
        $error("CTU_END records: %0d mv, %0d motion_edge, %0d mf", mv_end_cycles.size(), edge_end_cycles.size(),
               mf_end_cycles.size());
        errors++;
      end
    end
    $display("%0d PUs, %0d edge beats, %0d motion entries, %0d cycles", pus_seen, edges_seen, mf_seen, cycles);
    if (errors == 0 && exp_pu_q.size() == 0 && exp_edge_q.size() == 0 && exp_mf_q.size() == 0 &&
        (test_name == "ctb32" ? pus_seen == 5 && edges_seen == 12 && mf_seen == 10 && aborts == 3 :
         test_name == "col_wm_error" ? pus_seen == 5 && mf_reads == 4 :
         test_name == "col_drop" ? pus_seen == 60 && mf_reads == 12 && edges_seen == 12 && mf_seen == 48 :
         third_test ? pus_seen == 40 && mf_reads != 0 && edges_seen == 8 && mf_seen == 32 && cycles > 1500 :
         test_name == "col_prefetch" ? pus_seen == 40 && mf_reads == 8 && edges_seen == 8
                                         && mf_seen == 32 :
         test_name == "b_slice" ? pus_seen == 5 && mf_reads != 0 && mf_seen == 16 && edges_seen == 4 :
         test_name == "conceal_whole" ? pus_seen == 42 && mf_reads != 0 && edges_seen == 16 && mf_seen == 64 :
         test_name == "throughput" ? pus_seen == 6 * 128 + 6 * 20 && mf_reads != 0 && edges_seen == 48
                                     && mf_seen == 12 * 16
                                               : pus_seen == 11 && edges_seen == 12 && mf_seen == 48)) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
