module tb_perf_probe (
  input logic                      i_clk,
  input logic                      slice_valid,
  input logic                      slice_ready,
  input logic                      tu_cmd_valid,
  input logic                      tu_cmd_ready,
  input logic                      cu_valid,
  input logic                      cu_ready,
  input logic                      pred_valid,
  input logic                      pred_ready,
  input logic                      lf_valid,
  input logic                      lf_ready,
  input logic                      tu_valid,
  input logic                      tu_ready,
  input logic                      mv_valid,
  input logic                      mv_ready,
  input logic                      motion_edge_valid,
  input logic                      motion_edge_ready,
  input logic                      mf_valid,
  input logic                      mf_ready,
  input logic                      ipred_valid,
  input logic                      ipred_ready,
  input logic                      resid_valid,
  input logic                      resid_ready,
  input logic                      recon_valid,
  input logic                      recon_ready,
  input logic                      dbk_valid,
  input logic                      dbk_ready,
  input logic                      pic_wr_data_valid,
  input logic                      pic_wr_data_ready,
  input logic                      ref_rd_req_valid,
  input logic                      ref_rd_req_ready,
  input logic                      ref_rd_data_valid,
  input nv_axi_pkg::mem_rd_data_t  ref_rd_data,
  input logic                      cabac_busy,
  input logic [2:0]                cabac_bins
);

  localparam int unsigned STREAMS = 15;

  string names [STREAMS] = '{"slice", "tu_cmd", "cu", "pred", "lf", "tu", "mv", "motion_edge", "mf", "ipred",
                             "resid", "recon", "dbk", "pic_wr_data", "ref_rd_req"};
  logic [STREAMS-1:0] valid;
  logic [STREAMS-1:0] ready;

  int unsigned     kind;
  longint unsigned window [2];
  longint unsigned moved [2][STREAMS];
  longint unsigned stalled [2][STREAMS];
  longint unsigned busy_cycles [2];
  longint unsigned bin_count [2];
  longint unsigned miss_waiting [2];
  longint unsigned watermark_waiting [2];
  longint unsigned reads_open [2];
  longint unsigned ref_requests = 0;
  longint unsigned ref_beats = 0;
  longint unsigned ref_done = 0;
  longint unsigned ref_waiting = 0;
  longint unsigned ref_open = 0;

  initial begin
    for (int k = 0; k < 2; k++) begin
      window[k] = 0;
      busy_cycles[k] = 0;
      bin_count[k] = 0;
      miss_waiting[k] = 0;
      watermark_waiting[k] = 0;
      reads_open[k] = 0;
      for (int i = 0; i < STREAMS; i++) begin
        moved[k][i] = 0;
        stalled[k][i] = 0;
      end
    end
  end

  // streams between the units
  assign valid[0] = slice_valid;
  assign ready[0] = slice_ready;
  assign valid[1] = tu_cmd_valid;
  assign ready[1] = tu_cmd_ready;
  assign valid[2] = cu_valid;
  assign ready[2] = cu_ready;
  assign valid[3] = pred_valid;
  assign ready[3] = pred_ready;
  assign valid[4] = lf_valid;
  assign ready[4] = lf_ready;
  assign valid[5] = tu_valid;
  assign ready[5] = tu_ready;
  assign valid[6] = mv_valid;
  assign ready[6] = mv_ready;
  assign valid[7] = motion_edge_valid;
  assign ready[7] = motion_edge_ready;
  assign valid[8] = mf_valid;
  assign ready[8] = mf_ready;
  assign valid[9] = ipred_valid;
  assign ready[9] = ipred_ready;
  assign valid[10] = resid_valid;
  assign ready[10] = resid_ready;
  assign valid[11] = recon_valid;
  assign ready[11] = recon_ready;
  assign valid[12] = dbk_valid;
  assign ready[12] = dbk_ready;
  assign valid[13] = pic_wr_data_valid;
  assign ready[13] = pic_wr_data_ready;
  assign valid[14] = ref_rd_req_valid;
  assign ready[14] = ref_rd_req_ready;

  // counted while a job is in flight, in two sets: the cycles in which a clip's first picture (its only IRAP
  // picture in the measured clips) is the oldest job, and the others
  always @(posedge i_clk) begin
    if (tb_nv_vdec.u_jobs.pending.size() != 0) begin
      kind = tb_nv_vdec.u_jobs.jobs[tb_nv_vdec.u_jobs.pending[0]].unit == 0 ? 1 : 0;
      window[kind]++;
      for (int i = 0; i < STREAMS; i++) begin
        if (valid[i] && ready[i]) moved[kind][i]++;
        else if (valid[i]) stalled[kind][i]++;
      end
      if (cabac_busy) busy_cycles[kind]++;
      bin_count[kind] += longint'(cabac_bins);
      if (u_inter.u_cache.u_fill.miss_valid) miss_waiting[kind]++;
      if (u_inter.u_cache.u_fill.miss_valid && u_inter.u_cache.u_fill.wm_block) watermark_waiting[kind]++;
      reads_open[kind] += ref_open;
    end

    // mean read latency from the reads outstanding in each cycle (Little's law)
    ref_waiting += ref_open;
    if (valid[14] && ready[14]) begin
      ref_requests++;
      ref_open++;
    end
    if (ref_rd_data_valid) begin
      ref_beats++;
      if (ref_rd_data.last) begin
        ref_done++;
        ref_open--;
      end
    end
  end

  function automatic real share(input longint unsigned part, input longint unsigned whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  function automatic real per(input longint unsigned part, input real whole);
    return whole > 0.0 ? real'(part) / whole : 0.0;
  endfunction

  function automatic void report(input real inter_ctus, input real irap_ctus);
    string label [2] = '{"inter", "irap"};
    real ctus [2];
    ctus[0] = inter_ctus;
    ctus[1] = irap_ctus;
    for (int k = 0; k < 2; k++) begin
      $display("PERF %s: %0d cycles with a job in flight and a clip's %s the oldest, %0.1f CTUs", label[k],
               window[k], k == 1 ? "first picture" : "later picture", ctus[k]);
      foreach (names[i])
        $display("PERF %s stream %-12s moving %5.1f %%  stalled %5.1f %%  idle %5.1f %%  %0.1f transfers a CTU",
                 label[k], names[i], share(moved[k][i], window[k]), share(stalled[k][i], window[k]),
                 share(window[k] - moved[k][i] - stalled[k][i], window[k]), per(moved[k][i], ctus[k]));
      $display("PERF %s cabac busy %5.1f %%, %0.3f bins a busy cycle, %0.1f bins a CTU", label[k],
               share(busy_cycles[k], window[k]), per(bin_count[k], real'(busy_cycles[k])), per(bin_count[k], ctus[k]));
      $display("PERF %s reference misses queued %5.1f %%, head held by the watermark %5.1f %%, %0.1f reads in flight on average",
               label[k], share(miss_waiting[k], window[k]), share(watermark_waiting[k], window[k]),
               per(reads_open[k], real'(window[k])));
    end
    $display("PERF reference reads %0d (%0.1f a CTU), %0d beats, mean latency %0.1f cycles from request to last beat",
             ref_requests, per(ref_requests, inter_ctus + irap_ctus), ref_beats, per(ref_waiting, real'(ref_done)));
  endfunction

  // printed once the testbench has its figure
  initial begin
    wait (tb_nv_vdec.perf_ctus > 0.0);
    report(tb_nv_vdec.perf_ctus - real'(tb_nv_vdec.u_jobs.irap_samples) / 4096.0,
           real'(tb_nv_vdec.u_jobs.irap_samples) / 4096.0);
  end

endmodule

bind nv_vdec tb_perf_probe u_perf (.*);
