module tb_nv_intra_model;
  import nv_pkg::*;
  import tb_dump_pkg::*;
  import tb_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20_000_000;

  function automatic logic recon_differs(recon_rec_t got, recon_rec_t want);
    return got !== want;
  endfunction

  `include "intra_bench.svh"

  string      clip;
  string      dump;
  string      model_clip;
  int         reset_at;
  int         restart_at;

  rec_t slice_recs[$];
  rec_t pred_recs[$];
  rec_t resid_recs[$];
  rec_t ipred_recs[$];
  rec_t mv_recs[$];

  // the current picture of recon_NNNN.yuv
  int        pic_w;
  int        pic_h;
  int        log2_ctb;
  logic [15:0] planes[3][$];

  // K_PIC beats with the fields nv_intra reads
  function automatic void picture_beats(input rec_t pic_rec);
    pic_param_t pic;
    // slices.txt: POC, p010, then pic_param_t from width on
    pic = '0;
    pic.poc                    = poc_t'(pic_rec.values[0]);
    pic.width                  = X_W'(pic_rec.values[2]);
    pic.height                 = Y_W'(pic_rec.values[3]);
    pic.width_ctbs             = CTB_X_W'(pic_rec.values[4]);
    pic.height_ctbs            = CTB_Y_W'(pic_rec.values[5]);
    pic.log2_ctb               = 3'(pic_rec.values[7]);
    pic.bit_depth_luma         = 4'(pic_rec.values[13]);
    pic.bit_depth_chroma       = 4'(pic_rec.values[14]);
    pic.strong_intra_smoothing = pic_rec.values[24][0];
    pic.constrained_intra_pred = pic_rec.values[25][0];
    push_picture(pic);
  endfunction

  // recon_NNNN.yuv: planar, uncropped, 16-bit little endian when either bit depth is above 8
  function automatic logic read_picture(input int index, input logic wide);
    int fd;
    string name;
    name = $sformatf("%s/recon_%04d.yuv", dump, index);
    fd = $fopen(name, "rb");
    if (fd == 0) begin
      $error("cannot open %s", name);
      errors++;
      return 1'b0;
    end
    for (int c = 0; c < 3; c++) begin
      int count;
      planes[c].delete();
      count = c == 0 ? pic_w * pic_h : (pic_w / 2) * (pic_h / 2);
      for (int i = 0; i < count; i++) begin
        int low;
        int high;
        low  = $fgetc(fd);
        high = wide ? $fgetc(fd) : 0;
        if (low < 0 || high < 0) begin
          $error("%s ends early", name);
          errors++;
          $fclose(fd);
          return 1'b0;
        end
        planes[c].push_back(16'(low | (high << 8)));
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic int sample_at(input int c, input int x, input int y);
    int w;
    int h;
    w = c == 0 ? pic_w : pic_w / 2;
    h = c == 0 ? pic_h : pic_h / 2;
    if (x >= w || y >= h) begin
      return 0;
    end
    return int'(planes[c][y * w + x]);
  endfunction

  task automatic load();
    rec_t       pic_recs[$];
    int         p;
    rec_t       open_ctu;
    resid_rec_t resid_stream[$];
    pred_q.delete();
    resid_q.delete();
    ipred_q.delete();
    expect_q.delete();
    expected = 0;

    read_file({dump, "/slices.txt"}, slice_recs);
    read_file({dump, "/pred.txt"}, pred_recs);
    read_file({dump, "/resid.txt"}, resid_recs);
    read_file({dump, "/ipred.txt"}, ipred_recs);
    read_file({dump, "/mv.txt"}, mv_recs);
    if (slice_recs.size() == 0 || pred_recs.size() == 0 || resid_recs.size() == 0 || mv_recs.size() == 0) begin
      $error("a dump of %s is missing or empty", model_clip);
      errors++;
      return;
    end
    foreach (slice_recs[i]) begin
      if (slice_recs[i].kind == "pic") begin
        pic_recs.push_back(slice_recs[i]);
      end
    end

    // pred stream and the expected CTBs, picture by picture
    p = -1;
    foreach (pred_recs[i]) begin
      rec_t r;
      r = pred_recs[i];
      if (r.kind == "pic") begin
        p++;
        if (p >= pic_recs.size()) begin
          $error("pred.txt has more pictures than slices.txt");
          errors++;
          return;
        end
        pic_w    = int'(pic_recs[p].values[2]);
        pic_h    = int'(pic_recs[p].values[3]);
        log2_ctb = int'(pic_recs[p].values[7]);
        if (!read_picture(p, pic_recs[p].values[13] > 8 || pic_recs[p].values[14] > 8)) begin
          return;
        end
        picture_beats(pic_recs[p]);
      end else if (is_frame(r.kind)) begin
        push_pred(frame_kind(r.kind), PRED_CU, frame_payload(r));
        if (r.kind == "ctu") begin
          open_ctu = r;
        end else if (r.kind == "ctu_end") begin
          expect_ctb_records(SAMPLE_PAYLOAD_W'(frame_payload(open_ctu)), int'(open_ctu.values[1]),
                             int'(open_ctu.values[2]), log2_ctb);
        end else if (r.kind == "pic_end") begin
          expect_recon(K_PIC_END, '0);
        end
      end else if (r.kind == "cu") begin
        push_pred(K_DATA, PRED_CU, wide_t'(pred_cu_of(r)));
      end else if (r.kind == "tu") begin
        push_pred(K_DATA, PRED_TU, wide_t'(pred_tu_of(r)));
      end else begin
        $error("pred.txt: unknown record %s", r.kind);
        errors++;
      end
    end

    resid_records(resid_recs, resid_stream);
    foreach (resid_stream[i]) begin
      push_resid(resid_stream[i].kind, resid_stream[i].beat_kind, wide_t'(resid_stream[i].payload));
    end

    // the ipred stream: framing and PU geometry from mv.txt, the samples of each PU from ipred.txt in the
    // same order
    begin
      int next_ipred;
      next_ipred = 0;
      foreach (mv_recs[i]) begin
        rec_t r;
        r = mv_recs[i];
        if (r.kind == "pic") begin
          continue;
        end else if (is_frame(r.kind)) begin
          push_ipred(frame_kind(r.kind), IPRED_PU, frame_payload(r));
        end else if (r.kind == "pu") begin
          ipred_pu_t pu;
          int w;
          int h;
          pu = '0;
          pu.x          = 6'(r.values[0]);
          pu.y          = 6'(r.values[1]);
          pu.w          = 7'(r.values[2]);
          pu.h          = 7'(r.values[3]);
          pu.last_in_cu = r.values[16][0];
          w = int'(pu.w);
          h = int'(pu.h);
          push_ipred(K_DATA, IPRED_PU, wide_t'(pu));
          if (next_ipred >= ipred_recs.size() || ipred_recs[next_ipred].values.size() != w * h * 3 / 2) begin
            $error("ipred.txt: no prediction of %0d samples for PU %0d", w * h * 3 / 2, next_ipred);
            errors++;
            return;
          end
          for (int y = 0; y < h; y++) begin
            for (int x0 = 0; x0 < w; x0 += 8) begin
              logic [SAMPLE_PAYLOAD_W-1:0] payload;
              payload = '0;
              for (int k = 0; k < 8 && x0 + k < w; k++) begin
                payload[SAMPLE_W*k +: SAMPLE_W] = SAMPLE_W'(ipred_recs[next_ipred].values[y * w + x0 + k]);
              end
              push_ipred(K_DATA, IPRED_SAMPLE, wide_t'(payload));
            end
          end
          for (int y = 0; y < h / 2; y++) begin
            for (int x0 = 0; x0 < w / 2; x0 += 4) begin
              logic [SAMPLE_PAYLOAD_W-1:0] payload;
              payload = '0;
              for (int k = 0; k < 4 && x0 + k < w / 2; k++) begin
                for (int c = 0; c < 2; c++) begin
                  payload[SAMPLE_W*(2*k+c) +: SAMPLE_W] =
                    SAMPLE_W'(ipred_recs[next_ipred].values[w * h + 2 * (y * (w / 2) + x0 + k) + c]);
                end
              end
              push_ipred(K_DATA, IPRED_SAMPLE, wide_t'(payload));
            end
          end
          next_ipred++;
        end else begin
          $error("mv.txt: unknown record %s", r.kind);
          errors++;
        end
      end
      if (next_ipred != ipred_recs.size()) begin
        $error("ipred.txt holds %0d predictions, mv.txt %0d PUs", ipred_recs.size(), next_ipred);
        errors++;
      end
    end

    if ($value$plusargs("restart_at=%d", restart_at)) begin
      insert_restart(restart_at);
    end
  endtask

  // +restart_at=N puts an aborted attempt of CTU N (counted from 0 in stream order) in front of it: a CTB-sized
  // inter CU whose prediction is a ramp unlike the clip's, with transform blocks of cbf 0, then K_ABORT on every
  // stream. The blocks hold K_ABORT back on resid until the CU is copied, so the attempt writes the CTB's bottom
  // row into the above line, as an attempt aborted at its end (CTU_BITS) does. No recon record may come of it.
  function automatic int nth_ctu_pred(input int n);
    int seen;
    seen = 0;
    foreach (pred_q[i]) begin
      if (pred_q[i].kind == K_CTU) begin
        if (seen == n) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int nth_ctu_resid(input int n);
    int seen;
    seen = 0;
    foreach (resid_q[i]) begin
      if (resid_q[i].kind == K_CTU) begin
        if (seen == n) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic int nth_ctu_ipred(input int n);
    int seen;
    seen = 0;
    foreach (ipred_q[i]) begin
      if (ipred_q[i].kind == K_CTU) begin
        if (seen == n) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  function automatic void insert_restart(input int n);
    int at_pred;
    int at_resid;
    int at_ipred;
    int size;
    int ctu_log2;
    int tb_log2;
    pred_rec_t pred_attempt[$];
    resid_rec_t resid_attempt[$];
    ipred_rec_t attempt[$];
    pred_cu_t cu;
    ipred_pu_t pu;
    at_pred  = nth_ctu_pred(n);
    at_resid = nth_ctu_resid(n);
    at_ipred = nth_ctu_ipred(n);
    if (at_pred < 0 || at_resid < 0 || at_ipred < 0) begin
      $error("+restart_at=%0d: the clip has no such CTU", n);
      errors++;
      return;
    end
    // every picture of the clips has the CTB size of the last one
    ctu_log2 = log2_ctb;
    size = 1 << ctu_log2;

    // pred: K_CTU, one inter CU over the CTB and its blocks, K_ABORT; resid: the blocks' headers
    cu = '0;
    cu.log2_size   = 3'(ctu_log2);
    cu.pred_mode   = PRED_INTER;
    cu.luma_mode_0 = 6'd1;
    cu.luma_mode_1 = 6'd1;
    cu.luma_mode_2 = 6'd1;
    cu.luma_mode_3 = 6'd1;
    cu.chroma_mode = 6'd1;
    tb_log2 = ctu_log2 > 5 ? 5 : ctu_log2;
    pred_attempt.push_back(pred_q[at_pred]);
    pred_attempt.push_back('{kind: K_DATA, beat_kind: PRED_CU, payload: FRAME_W'(cu)});
    resid_attempt.push_back(resid_q[at_resid]);
    for (int q = 0; q < (1 << (2 * (ctu_log2 - tb_log2))); q++) begin
      for (int c = 0; c < 3; c++) begin
        pred_tu_t tu;
        resid_tu_t head;
        tu = '0;
        tu.comp      = comp_e'(c);
        tu.x         = 6'((q % 2) << tb_log2);
        tu.y         = 6'((q / 2) << tb_log2);
        tu.log2_size = 3'(c == 0 ? tb_log2 : tb_log2 - 1);
        head = '0;
        head.comp      = tu.comp;
        head.x         = tu.x;
        head.y         = tu.y;
        head.log2_size = tu.log2_size;
        head.zero      = 1'b1;
        pred_attempt.push_back('{kind: K_DATA, beat_kind: PRED_TU, payload: FRAME_W'(tu)});
        resid_attempt.push_back('{kind: K_DATA, beat_kind: RESID_TU, payload: (8*RESID_W)'(head)});
      end
    end
    pred_attempt.push_back('{kind: K_ABORT, beat_kind: PRED_CU, payload: '0});
    resid_attempt.push_back('{kind: K_ABORT, beat_kind: RESID_TU, payload: '0});
    for (int i = pred_attempt.size() - 1; i >= 0; i--) begin
      pred_q.insert(at_pred, pred_attempt[i]);
    end
    for (int i = resid_attempt.size() - 1; i >= 0; i--) begin
      resid_q.insert(at_resid, resid_attempt[i]);
    end

    // ipred: K_CTU, the PU and its ramp, K_ABORT
    attempt.push_back(ipred_q[at_ipred]);
    pu = '0;
    pu.w          = 7'(size);
    pu.h          = 7'(size);
    pu.last_in_cu = 1'b1;
    attempt.push_back('{kind: K_DATA, beat_kind: IPRED_PU, payload: SAMPLE_PAYLOAD_W'(pu)});
    for (int y = 0; y < size + size / 2; y++) begin
      for (int x0 = 0; x0 < size; x0 += 8) begin
        logic [SAMPLE_PAYLOAD_W-1:0] payload;
        payload = '0;
        for (int k = 0; k < 8; k++) begin
          payload[SAMPLE_W*k +: SAMPLE_W] = SAMPLE_W'((37 * (x0 + k) + 11 * y + 5) % 256);
        end
        attempt.push_back('{kind: K_DATA, beat_kind: IPRED_SAMPLE, payload: payload});
      end
    end
    attempt.push_back('{kind: K_ABORT, beat_kind: IPRED_PU, payload: '0});
    $display("aborted attempt of CTU %0d: %0d pred, %0d resid, %0d ipred records", n, pred_attempt.size(),
             resid_attempt.size(), attempt.size());
    for (int i = attempt.size() - 1; i >= 0; i--) begin
      ipred_q.insert(at_ipred, attempt[i]);
    end
  endfunction

  function automatic string load_summary();
    return $sformatf("%0d pred, %0d resid, %0d ipred records in, %0d recon records expected", pred_q.size(),
                     resid_q.size(), ipred_q.size(), expected);
  endfunction

  `include "tb_model_run.svh"

endmodule
