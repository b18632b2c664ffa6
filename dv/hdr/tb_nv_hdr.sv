module tb_nv_hdr #(
  parameter int unsigned NUM_STREAMS    = 16,
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH  = 10,
  parameter int unsigned PIC_IDS        = 1 << nv_pkg::PIC_ID_W
);

  import nv_pkg::*;
  import nv_axi_pkg::*;

  localparam int unsigned MAX_CYCLES   = 3000000;
  localparam logic [39:0] CONTEXT_BASE = 40'h00_0010_0000;

  logic i_clk;
  logic i_rst_n;

  logic               job_valid;
  logic               job_ready;
  job_start_t         job;
  logic               take_valid;
  job_t               take_job;
  logic               kill_valid;
  job_t               kill;
  logic               poc_valid;
  hdr_poc_t           poc_out;
  ring_port_t         hring;
  ring_ctl_t          hring_ctl;
  logic               la_valid;
  logic               la_ready;
  lookahead_t         la;
  logic               ps_rd_req_valid;
  logic               ps_rd_req_ready;
  mem_rd_req_t        ps_rd_req;
  logic               ps_rd_data_valid;
  mem_rd_data_t       ps_rd_data;
  logic               psw_wr_req_valid;
  logic               psw_wr_req_ready;
  mem_wr_req_t        psw_wr_req;
  logic               psw_wr_data_valid;
  logic               psw_wr_data_ready;
  mem_wr_data_t       psw_wr_data;
  logic               psw_wr_rsp_valid;
  mem_wr_rsp_t        psw_wr_rsp;
  logic               slice_valid;
  logic               slice_ready;
  slice_rec_t         slice_rec;
  logic               pic_info_valid;
  pic_info_t          pic_info;
  logic               job_done_valid;
  job_t               job_done;
  logic               job_done_damaged;
  pic_release_t       inter_release;
  logic               err_valid;
  err_event_t         err;

  nv_hdr #(
    .NUM_STREAMS(NUM_STREAMS),
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT),
    .MAX_BIT_DEPTH(MAX_BIT_DEPTH),
    .PIC_IDS(PIC_IDS)
  ) dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_job_valid(job_valid),
    .o_job_ready(job_ready),
    .i_job(job),
    .i_job_start_valid(take_valid),
    .i_job_start(take_job),
    .i_kill_valid(kill_valid),
    .i_kill(kill),
    .i_hring(hring),
    .o_hring_ctl(hring_ctl),
    .i_la_valid(la_valid),
    .o_la_ready(la_ready),
    .i_la(la),
    .o_ps_rd_req_valid(ps_rd_req_valid),
    .i_ps_rd_req_ready(ps_rd_req_ready),
    .o_ps_rd_req(ps_rd_req),
    .i_ps_rd_data_valid(ps_rd_data_valid),
    .i_ps_rd_data(ps_rd_data),
    .o_psw_wr_req_valid(psw_wr_req_valid),
    .i_psw_wr_req_ready(psw_wr_req_ready),
    .o_psw_wr_req(psw_wr_req),
    .o_psw_wr_data_valid(psw_wr_data_valid),
    .i_psw_wr_data_ready(psw_wr_data_ready),
    .o_psw_wr_data(psw_wr_data),
    .i_psw_wr_rsp_valid(psw_wr_rsp_valid),
    .i_psw_wr_rsp(psw_wr_rsp),
    .o_slice_valid(slice_valid),
    .i_slice_ready(slice_ready),
    .o_slice(slice_rec),
    .o_pic_info_valid(pic_info_valid),
    .o_pic_info(pic_info),
    .o_poc_valid(poc_valid),
    .o_poc(poc_out),
    .i_job_done_valid(job_done_valid),
    .i_job_done(job_done),
    .i_job_done_damaged(job_done_damaged),
    .i_release(inter_release),
    .o_err_valid(err_valid),
    .o_err(err)
  );

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = ~i_clk;
  end

  // every process of the testbench that drives the design assigns its signals with nonblocking
  // assignments, so the design never sees an input change at the edge that samples it.

  // byte stream, NAL units and jobs

  byte unsigned rbsp[$];
  int           ep_before[$];
  int           nal_start[$];
  int           nal_len[$];
  int           nal_offset[$];
  int           nal_job[$];
  int           job_first[$];
  int           job_count[$];
  int           errors;
  int           cycle;
  string        clip;
  string        exp_path;
  int           ready_pct;

  function automatic bit is_vcl(input int t);
    return t < 32;
  endfunction

  task automatic load_clip();
    int            fd;
    int            c;
    byte unsigned  raw[$];
    int            i;
    int            start;
    int            stop;
    int            zeros;
    int            removed;
    bit            au_has_vcl;
    int            type_now;
    int            n;
    bit            by_aud;

    fd = $fopen(clip, "rb");
    if (fd == 0) begin
      $error("cannot open %s", clip);
      $display("TEST FAILED");
      $finish;
    end
    c = $fgetc(fd);
    while (c != -1) begin
      raw.push_back(byte'(c));
      c = $fgetc(fd);
    end
    $fclose(fd);

    // streams with access unit delimiters are split at them only
    by_aud = 1'b0;
    for (int k = 0; k + 4 <= raw.size(); k++) begin
      if (raw[k] == 0 && raw[k+1] == 0 && raw[k+2] == 1 && ((raw[k+3] >> 1) & 6'h3f) == 35) begin
        by_aud = 1'b1;
      end
    end
    i = 0;
    au_has_vcl = 1'b0;
    while (i + 3 <= raw.size()) begin
      if (!(raw[i] == 0 && raw[i+1] == 0 && raw[i+2] == 1)) begin
        i++;
        continue;
      end
      start = i + 3;
      stop = start;
      while (stop + 3 <= raw.size() && !(raw[stop] == 0 && raw[stop+1] == 0 &&
                                         (raw[stop+2] == 1 || (raw[stop+2] == 0 && stop + 3 < raw.size() &&
                                                                raw[stop+3] == 1)))) begin
        stop++;
      end
      if (stop + 3 > raw.size()) begin
        stop = raw.size();
      end
      while (stop > start && raw[stop-1] == 0) begin
        stop--;
      end
      type_now = (raw[start] >> 1) & 6'h3f;

      // access unit boundaries
      if (job_first.size() == 0 || (by_aud && type_now == 35) ||
          (!by_aud && au_has_vcl && ((is_vcl(type_now) && (raw[start+2] & 8'h80) != 0) ||
                                     (type_now >= 32 && type_now <= 35) || type_now == 39 ||
                                     (type_now >= 41 && type_now <= 44)))) begin
        au_has_vcl = 1'b0;
        job_base_byte = i;
        job_first.push_back(nal_start.size());
        job_count.push_back(0);
      end
      if (is_vcl(type_now) && type_now <= 21) begin
        au_has_vcl = 1'b1;
      end

      // emulation prevention
      nal_start.push_back(rbsp.size());
      nal_offset.push_back(start - job_base_byte);
      nal_job.push_back(job_first.size() - 1);
      job_count[job_count.size()-1]++;
      zeros = 0;
      removed = 0;
      n = 0;
      for (int k = start; k < stop; k++) begin
        if (zeros >= 2 && raw[k] == 3) begin
          zeros = 0;
          removed++;
          continue;
        end
        rbsp.push_back(raw[k]);
        ep_before.push_back(removed);
        n++;
        zeros = raw[k] == 0 ? zeros + 1 : 0;
      end
      nal_len.push_back(n);
      i = stop;
    end
    $display("clip %s: %0d NAL units, %0d jobs", clip, nal_start.size(), job_first.size());
  endtask

  int job_base_byte;

  function automatic logic [31:0] rbsp_bits(input int nal, input int bit_pos, input int valid_bytes);
    logic [31:0] w;
    int          byte_idx;
    int          bit_idx;
    w = '0;
    for (int b = 0; b < 32; b++) begin
      byte_idx = (bit_pos + b) >> 3;
      bit_idx  = 7 - ((bit_pos + b) & 7);
      if (byte_idx < valid_bytes) begin
        w[31-b] = rbsp[nal_start[nal] + byte_idx][bit_idx];
      end else begin
        w[31-b] = 1'b1;
      end
    end
    return w;
  endfunction

  // header ring: the oldest NAL unit not finished, data arriving a few bytes per cycle

  int  ring_job;
  int  ring_index;
  int  ring_nal;
  int  ring_ptr;
  int  ring_arrived;
  // a killed job's data ends where the fetch stood, here after the first bytes of one NAL unit
  localparam int CUT_BYTES = 4;
  int  cut_nal = -1;
  bit  cut_done;
  bit  ring_at_end;
  int  jobs_done;
  int  handover_bit[$];
  // where each handed-over segment lies: its NAL unit offset, and the bit after its slice_pic_parameter_set_id
  // (0 for a picture's first segment), where slice_segment_address or dependent_slice_segment_flag begins
  int  handover_nal[$];
  int  handover_addr[$];

  function automatic bit rbsp_bit(input int nal, input int pos);
    return rbsp[nal_start[nal] + (pos >> 3)][7 - (pos & 7)];
  endfunction

  function automatic int after_pps_id(input int nal);
    int pos;
    int zeros;
    int nal_type;
    if (rbsp_bit(nal, 16)) return 0;
    nal_type = (rbsp[nal_start[nal]] >> 1) & 8'h3f;
    pos = nal_type >= 16 && nal_type <= 23 ? 18 : 17;
    zeros = 0;
    while (!rbsp_bit(nal, pos + zeros)) zeros++;
    return pos + 2 * zeros + 1;
  endfunction

  always_comb begin
    hring = '0;
    if (ring_job < job_first.size() && i_rst_n) begin
      hring.valid = 1'b1;
      hring.job   = job_t'(ring_job % 16);
      if (ring_at_end) begin
        hring.job_end = 1'b1;
      end else begin
        hring.window     = rbsp_bits(ring_nal, ring_ptr, ring_arrived);
        hring.avail      = 6'((ring_arrived * 8 - ring_ptr) > 32 ? 32 : ring_arrived * 8 - ring_ptr);
        hring.nal_end    = ring_arrived == nal_len[ring_nal] || (ring_nal == cut_nal && cut_done);
        hring.bit_pos    = 32'(ring_ptr);
        hring.removed    = 32'((ring_ptr >> 3) < nal_len[ring_nal] ? ep_before[nal_start[ring_nal] + (ring_ptr >> 3)]
                                                                    : ep_before[nal_start[ring_nal] + nal_len[ring_nal] - 1]);
        hring.nal_offset = 32'(nal_offset[ring_nal]);
        hring.nal_type   = 6'((rbsp[nal_start[ring_nal]] >> 1) & 8'h3f);
        hring.temporal_id_plus1 = 3'(rbsp[nal_start[ring_nal] + 1] & 8'h07);
      end
    end
  end

  always @(posedge i_clk) begin
    int job_n;
    int index_n;
    int nal_n;
    int ptr_n;
    int arrived_n;
    bit end_n;
    job_n     = ring_job;
    index_n   = ring_index;
    nal_n     = ring_nal;
    ptr_n     = ring_ptr;
    arrived_n = ring_arrived;
    end_n     = ring_at_end;
    if (!i_rst_n) begin
      job_n     = 0;
      index_n   = 0;
      nal_n     = 0;
      ptr_n     = 0;
      arrived_n = 0;
      end_n     = job_first.size() != 0 && job_count[0] == 0;
    end else if (ring_job < job_first.size()) begin
      if (hring_ctl.advance > hring.avail) begin
        $error("advance %0d above avail %0d", hring_ctl.advance, hring.avail);
        errors++;
      end
      if (ring_at_end) begin
        if (hring_ctl.advance != 0 || hring_ctl.handover) begin
          $error("advance or handover on a job-end marker");
          errors++;
        end
        if (hring_ctl.done) begin
          job_n     = ring_job + 1;
          jobs_done = jobs_done + 1;
          end_n     = 1'b0;
          index_n   = 0;
          ptr_n     = 0;
          arrived_n = 0;
          if (job_n < job_first.size()) begin
            if (job_count[job_n] == 0) begin
              end_n = 1'b1;
            end else begin
              nal_n = job_first[job_n];
            end
          end
        end
      end else begin
        ptr_n = ring_ptr + int'(hring_ctl.advance);
        if (hring_ctl.handover || hring_ctl.done) begin
          if (hring_ctl.handover) begin
            if (ptr_n % 8 != 0) begin
              $error("handover at bit %0d, not byte aligned", ptr_n);
              errors++;
            end
            handover_bit.push_back(ptr_n);
            handover_nal.push_back(nal_offset[ring_nal]);
            handover_addr.push_back(after_pps_id(ring_nal));
          end
          index_n   = ring_index + 1;
          arrived_n = 0;
          ptr_n     = 0;
          if (index_n >= job_count[ring_job] || (ring_nal == cut_nal && cut_done)) begin
            end_n = 1'b1;
          end else begin
            nal_n = job_first[ring_job] + index_n;
          end
        end else begin
          arrived_n = ring_arrived + $urandom_range(0, 6);
          if (arrived_n > nal_len[ring_nal]) begin
            arrived_n = nal_len[ring_nal];
          end
          if (ring_nal == cut_nal && arrived_n > CUT_BYTES) begin
            arrived_n = CUT_BYTES;
          end
        end
      end
    end
    ring_job     <= job_n;
    ring_index   <= index_n;
    ring_nal     <= nal_n;
    ring_ptr     <= ptr_n;
    ring_arrived <= arrived_n;
    ring_at_end  <= end_n;
  end

  // look-ahead records, one per VCL NAL unit and one at each job's end

  lookahead_t la_queue[$];
  bit         la_gap;

  task automatic build_lookahead();
    lookahead_t rec;
    int         nal;
    for (int j = 0; j < job_first.size(); j++) begin
      for (int k = 0; k < job_count[j]; k++) begin
        nal = job_first[j] + k;
        if (((rbsp[nal_start[nal]] >> 1) & 8'h3f) < 32) begin
          rec = '0;
          rec.job        = job_t'(j % 16);
          rec.nal_type   = 6'((rbsp[nal_start[nal]] >> 1) & 8'h3f);
          rec.nal_offset = 32'(nal_offset[nal]);
          for (int b = 0; b < 64; b++) begin
            if (16 + b < nal_len[nal] * 8) begin
              rec.header_bits[63-b] = rbsp[nal_start[nal] + 2 + b / 8][7 - b % 8];
            end
          end
          la_queue.push_back(rec);
        end
      end
      rec = '0;
      rec.job     = job_t'(j % 16);
      rec.job_end = 1'b1;
      la_queue.push_back(rec);
    end
  endtask

  int la_head;

  assign la_valid = la_head < la_queue.size() && !la_gap && i_rst_n;
  assign la       = la_head < la_queue.size() ? la_queue[la_head] : '0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (la_valid && la_ready) begin
        la_head <= la_head + 1;
      end
      la_gap <= la_valid && !la_ready ? la_gap : ($urandom_range(0, 99) < 20);
    end else begin
      la_head <= 0;
      la_gap  <= 1'b0;
    end
  end

  // job queue and completions

  int jobs_sent;
  int done_queue[$];
  int done_time[$];

  always_comb begin
    job = '0;
    job.job               = job_t'(jobs_sent % 16);
    job.context_base      = CONTEXT_BASE;
    job.rec.stream        = two_streams ? stream_t'(jobs_sent % 2) : '0;
    job.context_base      = two_streams && jobs_sent % 2 == 1 ? CONTEXT_BASE + 40'h4_0000 : CONTEXT_BASE;
    job.rec.tag           = tag_t'(jobs_sent);
    job.rec.flags         = jobs_sent == 0 || (two_streams && jobs_sent == 1) ||
                            (pass_jobs != 0 && jobs_sent % pass_jobs == 0) ? 8'h01 : 8'h00;
    job.rec.desc_addr     = 40'h20_0000_0000;
    job.rec.luma_base     = 40'h01_0000_0000 + 40'(jobs_sent) * 40'h100_0000;
    job.rec.chroma_base   = 40'h01_0080_0000 + 40'(jobs_sent) * 40'h100_0000;
    job.rec.mf_base       = 40'h01_00f0_0000 + 40'(jobs_sent) * 40'h100_0000;
    job.rec.pitch         = job_pitch.exists(jobs_sent) ? 16'(job_pitch[jobs_sent]) : 16'd4096;
    job.rec.ref_base      = 40'h02_0000_0000 + 40'(jobs_sent) * 40'h100_0000;
    job.rec.ref_luma_size = 32'h0090_0000;
    job.rec.max_width     = job_max_width.exists(jobs_sent) ? 16'(job_max_width[jobs_sent]) : 16'd4096;
    job.rec.max_height    = 16'd2176;
  end

  assign job_valid  = i_rst_n && jobs_sent < job_first.size();
  // nv_bsdma takes each job before nv_hdr may start it, here as soon as the previous job has started
  int jobs_taken;
  assign take_valid = i_rst_n && jobs_taken == jobs_sent && jobs_sent < job_first.size();
  assign take_job   = job_t'(jobs_sent % 16);
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_taken <= 0;
    end else if (take_valid) begin
      jobs_taken <= jobs_taken + 1;
    end
  end

  // +kill_last: the last job is killed after nv_bsdma has taken it and before nv_hdr starts it
  // +kill_done=N: job N is killed after nv_hdr has finished it, while job N+1 is parsed
  // +kill_in_header: the last job is killed inside its first slice segment header, and its data is cut there
  bit kill_last;
  bit kill_last_sent;
  int kill_done;
  bit kill_done_sent;
  bit kill_in_header;
  int cut_wait;
  always @(posedge i_clk) begin
    kill_valid <= 1'b0;
    if (!i_rst_n) begin
      kill_last_sent <= 1'b0;
      kill_done_sent <= 1'b0;
      cut_done       <= 1'b0;
      cut_wait       <= 0;
    end else if (kill_last && !kill_last_sent && jobs_taken == job_first.size() && jobs_sent < job_first.size()) begin
      kill_valid     <= 1'b1;
      kill           <= job_t'((job_first.size() - 1) % 16);
      kill_last_sent <= 1'b1;
    end else if (kill_done >= 0 && !kill_done_sent && jobs_sent == kill_done + 2) begin
      kill_valid     <= 1'b1;
      kill           <= job_t'(kill_done % 16);
      kill_done_sent <= 1'b1;
    end else if (kill_in_header && cut_wait == 0 && ring_nal == cut_nal && ring_ptr >= 16 &&
                 ring_arrived == CUT_BYTES) begin
      kill_valid <= 1'b1;
      kill       <= job_t'(ring_job % 16);
      cut_wait   <= 1;
    end
    // the fetch stops a few cycles after the kill
    if (i_rst_n && cut_wait != 0 && !cut_done) begin
      cut_wait <= cut_wait + 1;
      cut_done <= cut_wait == 3;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      jobs_sent <= 0;
    end else if (job_valid && job_ready) begin
      jobs_sent <= jobs_sent + 1;
    end
  end

  // completions as the controller reports them: damaged when told so by +damage, when the picture used a
  // damaged reference, or when a reference still in flight at its start completed damaged
  bit   slot_damaged[16];
  bit   info_uses_damaged[16];
  // a decoded picture sends pic_info at its start and again before its end, with the damage of its lists
  bit   info_open[16];
  poc_t info_poc_first[16];
  logic [MAX_JOBS-1:0] info_ref_jobs[16];
  int   damage_jobs[$];
  int   damage_by_dpb;
  int   damage_by_flight;
  int   done_min;
  int   done_max;
  bit   damage_check;

  function automatic bit forced_damage(input int job_index);
    foreach (damage_jobs[k]) begin
      if (damage_jobs[k] == job_index) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge i_clk) begin
    int  slot;
    bit  damaged;
    job_done_valid   <= 1'b0;
    job_done_damaged <= 1'b0;
    if (done_queue.size() != 0 && done_time[0] <= cycle) begin
      slot    = done_queue.pop_front();
      damaged = forced_damage(slot_job_index[slot]) || info_uses_damaged[slot] ||
                (info_ref_jobs[slot] & MAX_JOBS'(slot_damaged_bits())) != '0;
      void'(done_time.pop_front());
      job_done_valid   <= 1'b1;
      job_done         <= job_t'(slot);
      job_done_damaged <= damaged;
      if (damaged && !forced_damage(slot_job_index[slot])) begin
        if (info_uses_damaged[slot]) begin
          damage_by_dpb++;
        end else begin
          damage_by_flight++;
        end
      end
      slot_damaged[slot] = damaged;
      on_completion(slot, damaged);
    end
  end

  function automatic logic [15:0] slot_damaged_bits();
    logic [15:0] bits;
    foreach (slot_damaged[k]) begin
      bits[k] = slot_damaged[k];
    end
    return bits;
  endfunction

  // picture numbers: the testbench stands for nv_inter and acknowledges every release after a random delay
  int   ack_delay;
  int   ack_queue[$];
  int   ack_time[$];
  bit   id_held[int];
  int   id_stream[int];
  longint id_poc[int];
  logic [39:0] id_ref_base[int];
  bit   id_released_once[int];
  int   reuses;
  int   ids_allocated;

  always @(posedge i_clk) begin
    inter_release <= '0;
    if (i_rst_n && ack_queue.size() != 0 && ack_time[0] <= cycle) begin
      inter_release.valid  <= 1'b1;
      inter_release.pic_id <= pic_id_t'(ack_queue[0]);
      id_held.delete(ack_queue[0]);
      id_released_once[ack_queue[0]] = 1'b1;
      void'(ack_queue.pop_front());
      void'(ack_time.pop_front());
    end
  end

  task automatic check_numbers(input int job_index);
    int id;
    id = int'(cur_pic.pic_id);
    if (id >= PIC_IDS) begin
      $error("picture number %0d out of range", id);
      errors++;
    end
    if (id_held.exists(id)) begin
      $error("picture number %0d handed out again before its release was acknowledged", id);
      errors++;
    end
    if (id_released_once.exists(id)) begin
      reuses++;
    end
    ids_allocated++;
    id_held[id]     = 1'b1;
    id_stream[id]   = int'(cur_pic.stream);
    id_poc[id]      = $signed(cur_pic.poc);
    id_ref_base[id] = 40'h02_0000_0000 + 40'(job_index) * 40'h100_0000;
    check("reference copy luma base", cur_pic.ref_luma_base, id_ref_base[id]);
    check("reference copy chroma base", cur_pic.ref_chroma_base, id_ref_base[id] + 40'h0090_0000);
    for (int s = 0; s < DPB_SIZE; s++) begin
      if (cur_pic.refs[s].valid) begin
        id = int'(cur_pic.refs[s].pic_id);
        if (!id_held.exists(id) || id_stream[id] != int'(cur_pic.stream) || id_poc[id] != $signed(cur_pic.refs[s].poc)) begin
          $error("DPB entry %0d (POC %0d) carries picture number %0d, which is not that picture's", s,
                 $signed(cur_pic.refs[s].poc), id);
          errors++;
        end else begin
          check($sformatf("DPB entry %0d reference copy luma base", s), cur_pic.refs[s].ref_luma_base,
                id_ref_base[id]);
          check($sformatf("DPB entry %0d reference copy chroma base", s), cur_pic.refs[s].ref_chroma_base,
                id_ref_base[id] + 40'h0090_0000);
        end
      end
    end
    for (int r = 0; r < DPB_SIZE; r++) begin
      if (cur_pic.release_valid[r]) begin
        id = int'(cur_pic.release_id[r]);
        if (!id_held.exists(id) || id == int'(cur_pic.pic_id)) begin
          $error("release of picture number %0d, which no picture holds", id);
          errors++;
        end
        for (int s = 0; s < DPB_SIZE; s++) begin
          if (cur_pic.refs[s].valid && int'(cur_pic.refs[s].pic_id) == id) begin
            $error("release of picture number %0d, still in DPB entry %0d", id, s);
            errors++;
          end
        end
        ack_queue.push_back(id);
        ack_time.push_back(cycle + $urandom_range(1, ack_delay));
      end
    end
    for (int r = 1; r < DPB_SIZE; r++) begin
      if (cur_pic.release_valid[r] && !cur_pic.release_valid[r - 1]) begin
        $error("release entries are not packed from entry 0");
        errors++;
      end
    end
  endtask

  // damage: the expected flag of a picture follows from the RPS entries that its slices' lists use and from
  // the pictures told damaged
  typedef struct {
    int     job_index;
    int     stream;
    longint poc;
    longint ref_poc[$];
    bit     ref_present[$];
    bit     ref_used[$];
    bit     checked;
  } pic_note_t;

  int       slot_job_index[16];
  pic_note_t slot_note[16];
  bit       exp_damaged[string];
  bit       exp_at_start[string];
  int       damage_done_cycle[string];
  int       damaged_pictures;

  function automatic string pic_key(input int stream, input longint poc);
    return $sformatf("%0d:%0d", stream, poc);
  endfunction

  task automatic on_completion(input int slot, input bit damaged);
    bit     want;
    string  key;
    if (!slot_note[slot].checked) begin
      return;
    end
    want = forced_damage(slot_note[slot].job_index);
    foreach (slot_note[slot].ref_poc[k]) begin
      key = pic_key(slot_note[slot].stream, slot_note[slot].ref_poc[k]);
      if (slot_note[slot].ref_used[k] &&
          (!slot_note[slot].ref_present[k] || (exp_damaged.exists(key) && exp_damaged[key]))) begin
        want = 1'b1;
      end
    end
    key = pic_key(slot_note[slot].stream, slot_note[slot].poc);
    exp_damaged[key] = want;
    damage_done_cycle[key] = cycle;
    if (want) begin
      damaged_pictures++;
    end
    if (damage_check) begin
      check($sformatf("damaged flag at the completion of job %0d (POC %0d)", slot_note[slot].job_index,
                      slot_note[slot].poc), damaged, want);
    end
    slot_note[slot].checked = 1'b0;
  endtask

  // damage of a picture that its references' completions so far imply
  function automatic bit damage_known(input pic_note_t note);
    string key;
    foreach (note.ref_poc[k]) begin
      key = pic_key(note.stream, note.ref_poc[k]);
      if (note.ref_used[k] && (!note.ref_present[k] || (exp_damaged.exists(key) && exp_damaged[key]))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the DPB flag is set at the completion that reported the damage and never before
  task automatic check_dpb_damage();
    string key;
    for (int s = 0; s < DPB_SIZE; s++) begin
      if (cur_pic.refs[s].valid) begin
        key = pic_key(int'(cur_pic.stream), $signed(cur_pic.refs[s].poc));
        if (cur_pic.refs[s].damaged && !(exp_damaged.exists(key) && exp_damaged[key]) &&
            !(exp_at_start.exists(key) && exp_at_start[key])) begin
          $error("DPB entry %0d (POC %0d) is marked damaged", s, $signed(cur_pic.refs[s].poc));
          errors++;
        end
        if (!cur_pic.refs[s].damaged && exp_damaged.exists(key) && exp_damaged[key] &&
            damage_done_cycle[key] < info_cycle[cur_pic.job]) begin
          $error("DPB entry %0d (POC %0d) is not marked damaged after its completion", s,
                 $signed(cur_pic.refs[s].poc));
          errors++;
        end
      end
    end
  endtask

  // memory model of the parameter-set store

  logic [255:0] mem [longint];
  mem_rd_req_t  rd_pending[$];
  int           rd_time[$];
  int           rd_beat;
  mem_wr_req_t  wr_pending[$];
  int           wr_beat;
  int           rsp_time[$];
  int           reads_issued;
  int           writes_issued;
  int           write_rsp_outstanding;

  // every burst stays inside one slot of the context area
  task automatic check_write_place(input mem_wr_req_t req);
    longint offset;
    longint last;
    longint slot_bytes;
    offset = longint'(req.addr) - longint'(CONTEXT_BASE);
    if (two_streams && offset >= 262144) begin
      offset -= 262144;
    end
    last = offset + 32 * (int'(req.len) + 1) - 1;
    slot_bytes = offset < 65536 ? 4096 : 2048;
    if (offset < 0 || last >= 196608 || offset / slot_bytes != last / slot_bytes) begin
      $error("write burst at %h, %0d beats, leaves its parameter-set slot", req.addr, req.len + 1);
      errors++;
    end
    foreach (nowrite_sps[k]) begin
      if (offset / 4096 == nowrite_sps[k] && offset < 65536) begin
        $error("write to the slot of SPS %0d, which was refused", nowrite_sps[k]);
        errors++;
      end
    end
  endtask

  always @(posedge i_clk) begin
    ps_rd_req_ready   <= $urandom_range(0, 99) < ready_pct;
    psw_wr_req_ready  <= $urandom_range(0, 99) < ready_pct;
    psw_wr_data_ready <= $urandom_range(0, 99) < ready_pct;
  end

  always @(posedge i_clk) begin
    ps_rd_data_valid <= 1'b0;
    psw_wr_rsp_valid <= 1'b0;
    if (!i_rst_n) begin
      rd_beat <= 0;
      wr_beat <= 0;
      write_rsp_outstanding = 0;
    end else begin
      if (ps_rd_req_valid && ps_rd_req_ready) begin
        if (write_rsp_outstanding != 0) begin
          $error("parameter-set read issued with %0d writes outstanding", write_rsp_outstanding);
          errors++;
        end
        if (ps_rd_req.addr[4:0] != 0 || ps_rd_req.addr[11:5] + ps_rd_req.len < ps_rd_req.addr[11:5]) begin
          $error("read request misaligned or crossing 4 KB at %h", ps_rd_req.addr);
          errors++;
        end
        rd_pending.push_back(ps_rd_req);
        rd_time.push_back(cycle + $urandom_range(4, 40));
        reads_issued++;
      end
      if (rd_pending.size() != 0 && rd_time[0] <= cycle) begin
        ps_rd_data_valid     <= 1'b1;
        ps_rd_data.sub_id    <= '0;
        ps_rd_data.error     <= 1'b0;
        ps_rd_data.last      <= rd_beat == int'(rd_pending[0].len);
        ps_rd_data.data      <= mem.exists(longint'(rd_pending[0].addr) + 32 * rd_beat) ?
                                mem[longint'(rd_pending[0].addr) + 32 * rd_beat] : '0;
        if (rd_beat == int'(rd_pending[0].len)) begin
          rd_beat <= 0;
          void'(rd_pending.pop_front());
          void'(rd_time.pop_front());
        end else begin
          rd_beat <= rd_beat + 1;
        end
      end

      if (psw_wr_req_valid && psw_wr_req_ready) begin
        check_write_place(psw_wr_req);
        wr_pending.push_back(psw_wr_req);
        writes_issued++;
        write_rsp_outstanding++;
      end
      if (psw_wr_data_valid && psw_wr_data_ready) begin
        if (wr_pending.size() == 0) begin
          $error("write data ahead of its request");
          errors++;
        end else begin
          mem[longint'(wr_pending[0].addr) + 32 * wr_beat] = psw_wr_data.data;
          if (psw_wr_data.last != (wr_beat == int'(wr_pending[0].len))) begin
            $error("write last flag wrong at beat %0d", wr_beat);
            errors++;
          end
          if (wr_beat == int'(wr_pending[0].len)) begin
            wr_beat <= 0;
            void'(wr_pending.pop_front());
            rsp_time.push_back(cycle + $urandom_range(3, 30));
          end else begin
            wr_beat <= wr_beat + 1;
          end
        end
      end
      if (rsp_time.size() != 0 && rsp_time[0] <= cycle) begin
        psw_wr_rsp_valid      <= 1'b1;
        psw_wr_rsp.error      <= 1'b0;
        psw_wr_rsp.dropped    <= 1'b0;
        write_rsp_outstanding--;
        void'(rsp_time.pop_front());
      end
    end
  end

  // expected values and the slice-stream checker

  string exp_lines[$];
  int    exp_index;
  string gen_name;
  int    drop_pics[$];
  int    exp_errors[$];
  int    exp_error_bits[$];
  int    exp_error_slices[$];
  int    exp_error_ctus[$];
  int    exp_error_nals[$];
  int    exp_error_details[$];
  int    end_addr_override[int];
  int    job_status[int];
  int    job_max_width[int];
  int    job_pitch[int];
  longint conceal_poc[int];
  longint conceal_ref[int];
  // a concealed picture expected to have no reference, so mid-grey
  localparam longint CONCEAL_GREY = 64'h7fff_ffff_ffff;
  int    nowrite_sps[$];
  longint listpoc[$];
  // grey list entries: picture POC, list, index, the POC and long-term flag that the entry stands for
  longint greypoc[$];
  // pictures lost from the played stream, and jobs whose picture finds no free DPB slot
  longint absent_pocs[$];
  bit    unstored_jobs[int];
  bit    conceal_open;

  task automatic load_adjustments(input string path);
    int    fd;
    string line;
    string word;
    int    a;
    int    b;
    int    c;
    int    d;
    int    e;
    int    f;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      errors++;
      return;
    end
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if ($sscanf(line, "drop %d", a) == 1) begin
        drop_pics.push_back(a);
      end else if ($sscanf(line, "err %d %d %d %d %d %d", a, b, c, d, e, f) == 6) begin
        exp_errors.push_back(a);
        exp_error_bits.push_back(b);
        exp_error_slices.push_back(c);
        exp_error_ctus.push_back(d);
        exp_error_nals.push_back(e);
        exp_error_details.push_back(f);
      end else if ($sscanf(line, "err %d %d %d %d %d", a, b, c, d, e) == 5) begin
        exp_errors.push_back(a);
        exp_error_bits.push_back(b);
        exp_error_slices.push_back(c);
        exp_error_ctus.push_back(d);
        exp_error_nals.push_back(e);
        exp_error_details.push_back(-1);
      end else if ($sscanf(line, "err %d %d %d %d", a, b, c, d) == 4) begin
        exp_errors.push_back(a);
        exp_error_bits.push_back(b);
        exp_error_slices.push_back(c);
        exp_error_ctus.push_back(d);
        exp_error_nals.push_back(-1);
        exp_error_details.push_back(-1);
      end else if ($sscanf(line, "err %d %d", a, b) == 2) begin
        exp_errors.push_back(a);
        exp_error_bits.push_back(b);
        exp_error_slices.push_back(-1);
        exp_error_ctus.push_back(-1);
        exp_error_nals.push_back(-1);
        exp_error_details.push_back(-1);
      end else if ($sscanf(line, "err %d", a) == 1) begin
        exp_errors.push_back(a);
        exp_error_bits.push_back(-1);
        exp_error_slices.push_back(-1);
        exp_error_ctus.push_back(-1);
        exp_error_nals.push_back(-1);
        exp_error_details.push_back(-1);
      end else if ($sscanf(line, "endaddr %d %d", a, b) == 2) begin
        end_addr_override[a] = b;
      end else if ($sscanf(line, "status %d %d", a, b) == 2) begin
        job_status[a] = b;
      end else if ($sscanf(line, "conceal_grey %d %d", a, b) == 2) begin
        conceal_poc[a] = b;
        conceal_ref[a] = CONCEAL_GREY;
        job_status[a] = 0;
      end else if ($sscanf(line, "conceal %d %d %d", a, b, c) == 3) begin
        conceal_poc[a] = b;
        conceal_ref[a] = c;
        job_status[a] = 0;
      end else if ($sscanf(line, "max_width %d %d", a, b) == 2) begin
        job_max_width[a] = b;
      end else if ($sscanf(line, "pitch %d %d", a, b) == 2) begin
        job_pitch[a] = b;
      end else if ($sscanf(line, "greypoc %d %d %d %d %d", a, b, c, d, e) == 5) begin
        greypoc.push_back(a);
        greypoc.push_back(b);
        greypoc.push_back(c);
        greypoc.push_back(d);
        greypoc.push_back(e);
      end else if ($sscanf(line, "listpoc %d %d %d %d", a, b, c, d) == 4) begin
        listpoc.push_back(a);
        listpoc.push_back(b);
        listpoc.push_back(c);
        listpoc.push_back(d);
      end else if ($sscanf(line, "nowrite_sps %d", a) == 1) begin
        nowrite_sps.push_back(a);
      end else if ($sscanf(line, "absent %d", a) == 1) begin
        absent_pocs.push_back(a);
      end else if ($sscanf(line, "unstored %d", a) == 1) begin
        unstored_jobs[a] = 1'b1;
      end
    end
    $fclose(fd);
  endtask

  // the lines of a picture that is not decoded leave the expectations
  task automatic apply_drops();
    string kept[$];
    int    pic;
    bit    dropping;
    pic = -1;
    dropping = 0;
    foreach (exp_lines[i]) begin
      if (exp_lines[i].substr(0, 0) == "P") begin
        pic++;
        dropping = 0;
        foreach (drop_pics[k]) begin
          if (drop_pics[k] == pic) begin
            dropping = 1;
          end
        end
      end else if (exp_lines[i].substr(0, 0) == "K") begin
        dropping = 0;
      end
      if (!dropping) begin
        kept.push_back(exp_lines[i]);
      end
    end
    exp_lines = kept;
  endtask

  task automatic load_expected();
    int    fd;
    string line;
    fd = $fopen(exp_path, "r");
    if (fd == 0) begin
      $error("cannot open %s", exp_path);
      $display("TEST FAILED");
      $finish;
    end
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() > 1) begin
        exp_lines.push_back(line);
      end
    end
    $fclose(fd);
  endtask

  function automatic void split_ints(input string line, output longint values[$]);
    longint v;
    bit     neg;
    bit     in_num;
    values.delete();
    v = 0;
    neg = 0;
    in_num = 0;
    for (int i = 2; i < line.len(); i++) begin
      if (line[i] == "-") begin
        neg = 1;
      end else if (line[i] >= "0" && line[i] <= "9") begin
        v = v * 10 + (line[i] - "0");
        in_num = 1;
      end else if (in_num) begin
        values.push_back(neg ? -v : v);
        v = 0;
        neg = 0;
        in_num = 0;
      end
    end
    if (in_num) begin
      values.push_back(neg ? -v : v);
    end
  endfunction

  function automatic string next_line(input string kind);
    string line;
    if (exp_index >= exp_lines.size()) begin
      $error("no expected line left, wanted %s", kind);
      errors++;
      return "";
    end
    line = exp_lines[exp_index];
    if (line.substr(0, 0) != kind) begin
      $error("expected a %s line, found: %s", kind, line);
      errors++;
      return "";
    end
    exp_index++;
    return line;
  endfunction

  task automatic check(input string what, input longint got, input longint want);
    if (got != want) begin
      $error("cycle %0d: %s is %0d, expected %0d", cycle, what, got, want);
      errors++;
    end
  endtask

  logic [PIC_PARAM_BEATS*PARAM_W-1:0]   pic_words;
  logic [SLICE_PARAM_BEATS*PARAM_W-1:0] slice_words;
  logic [8*1000-1:0]                    scaling_bytes;
  pic_param_t                           cur_pic;
  slice_param_t                         cur_slice;
  longint                               exp_weights[$];
  longint                               exp_entries[$];
  int                                   entries_seen;
  int                                   weights_seen;
  int                                   scaling_seen;
  bit                                   pic_open;
  int                                   pics_seen;
  int                                   slices_seen;
  int                                   expected_data_bit[$];
  int                                   slice_nal[$];
  int                                   slice_addr_bit[$];
  longint                               exp_pic_poc[$];
  int                                   pic_end_seen;

  task automatic close_slice();
    check("weight beats", weights_seen, exp_weights.size() / 8);
    check("entry beats", entries_seen, exp_entries.size());
    weights_seen = 0;
    entries_seen = 0;
    exp_weights.delete();
    exp_entries.delete();
  endtask

  task automatic on_pic();
    longint v[$];
    string  line;
    cur_pic = pic_param_t'(pic_words[$bits(pic_param_t)-1:0]);
    check_numbers(slot_job_index[cur_pic.job]);
    if (damage_check) begin
      check_dpb_damage();
    end
    slot_note[cur_pic.job].job_index = slot_job_index[cur_pic.job];
    slot_note[cur_pic.job].stream    = int'(cur_pic.stream);
    slot_note[cur_pic.job].poc       = $signed(cur_pic.poc);
    slot_note[cur_pic.job].ref_poc.delete();
    slot_note[cur_pic.job].ref_present.delete();
    slot_note[cur_pic.job].ref_used.delete();
    slot_note[cur_pic.job].checked   = 1'b0;
    if (info_jobs.size() != 0 && conceal_poc.exists(info_jobs[0])) begin
      job_index = info_jobs.pop_front();
      check("concealed picture POC", $signed(cur_pic.poc), conceal_poc[job_index]);
      void'(info_pocs.pop_front());
      if (conceal_ref[job_index] == CONCEAL_GREY) begin
        check("concealed picture without a reference is grey", cur_pic.conceal_grey, 1);
      end else if (cur_pic.conceal_grey) begin
        $error("concealed picture has no reference");
        errors++;
      end else begin
        check("concealment reference POC", $signed(cur_pic.refs[cur_pic.conceal_slot].poc), conceal_ref[job_index]);
      end
      conceal_open = 1'b1;
      pic_open = 1'b1;
      scaling_pending = cur_pic.scaling_list_enabled;
      scaling_seen = 0;
      return;
    end
    line = next_line("P");
    split_ints(line, v);
    if (v.size() != 27) begin
      $error("expected picture line has %0d fields, not 27: %s", v.size(), line);
      errors++;
      return;
    end
    check("poc", $signed(cur_pic.poc), v[0]);
    exp_pic_poc.push_back(v[0]);
    check("width", cur_pic.width, v[1]);
    check("height", cur_pic.height, v[2]);
    check("log2_ctb", cur_pic.log2_ctb, v[3]);
    check("log2_min_cb", cur_pic.log2_min_cb, v[4]);
    check("bit_depth_luma", cur_pic.bit_depth_luma, v[5]);
    check("bit_depth_chroma", cur_pic.bit_depth_chroma, v[6]);
    check("scaling_list_enabled", cur_pic.scaling_list_enabled, v[7]);
    check("sao_enabled", cur_pic.sao_enabled, v[8]);
    check("amp_enabled", cur_pic.amp_enabled, v[9]);
    check("pcm_enabled", cur_pic.pcm_enabled, v[10]);
    check("tiles_enabled", cur_pic.tiles_enabled, v[11]);
    check("entropy_coding_sync", cur_pic.entropy_coding_sync, v[12]);
    check("sign_data_hiding", cur_pic.sign_data_hiding, v[13]);
    check("cu_qp_delta_enabled", cur_pic.cu_qp_delta_enabled, v[14]);
    check("transform_skip_enabled", cur_pic.transform_skip_enabled, v[15]);
    check("transquant_bypass_enabled", cur_pic.transquant_bypass_enabled, v[16]);
    check("constrained_intra_pred", cur_pic.constrained_intra_pred, v[17]);
    check("weighted_pred", cur_pic.weighted_pred, v[18]);
    check("weighted_bipred", cur_pic.weighted_bipred, v[19]);
    check("temporal_mvp_enabled", cur_pic.temporal_mvp_enabled, v[20]);
    check("strong_intra_smoothing", cur_pic.strong_intra_smoothing, v[21]);
    check("size_ctbs", cur_pic.size_ctbs, v[22]);
    check("log2_min_tb", cur_pic.log2_min_tb, v[23]);
    check("log2_max_tb", cur_pic.log2_max_tb, v[24]);
    check("max_th_depth_inter", cur_pic.max_th_depth_inter, v[25]);
    check("max_th_depth_intra", cur_pic.max_th_depth_intra, v[26]);
    begin
      longint refs[$];
      split_ints(next_line("R"), refs);
      for (int k = 0; k < int'(refs[0]); k++) begin
        bit lost;
        lost = 1'b0;
        foreach (absent_pocs[a]) begin
          if (absent_pocs[a] == refs[1 + 2 * k]) begin
            lost = 1'b1;
          end
        end
        slot_note[cur_pic.job].ref_poc.push_back(refs[1 + 2 * k]);
        slot_note[cur_pic.job].ref_present.push_back(refs[2 + 2 * k] != 0 && !lost);
        slot_note[cur_pic.job].ref_used.push_back(1'b0);
      end
      slot_note[cur_pic.job].checked = 1'b1;
      exp_at_start[pic_key(int'(cur_pic.stream), $signed(cur_pic.poc))] = damage_known(slot_note[cur_pic.job]);
    end
    if (info_jobs.size() == 0) begin
      $error("picture parameters without picture information");
      errors++;
    end else begin
      job_index = info_jobs.pop_front();
      check("job", cur_pic.job, job_index % 16);
      check("luma_base", cur_pic.luma_base, 40'h01_0000_0000 + 40'(job_index) * 40'h100_0000);
      check("pic_info POC", info_pocs.pop_front(), v[0]);
    end
    pic_open = 1'b1;
    pics_seen++;
    scaling_seen = 0;
    if (cur_pic.scaling_list_enabled) begin
      scaling_pending = 1'b1;
    end
    if (exp_index < exp_lines.size() && exp_lines[exp_index].substr(0, 0) == "T") begin
      split_ints(next_line("T"), v);
      check("num_tile_cols", cur_pic.num_tile_cols, v[0]);
      check("num_tile_rows", cur_pic.num_tile_rows, v[1]);
      for (int k = 0; k < int'(v[0]); k++) begin
        check($sformatf("tile column %0d start", k), cur_pic.tile_col_start[CTB_X_W*k +: CTB_X_W], v[2 + k]);
      end
      for (int k = 0; k < int'(v[1]); k++) begin
        check($sformatf("tile row %0d start", k), cur_pic.tile_row_start[CTB_Y_W*k +: CTB_Y_W], v[2 + v[0] + k]);
      end
    end
  endtask

  bit     scaling_pending;
  int     info_jobs[$];
  longint info_pocs[$];
  int     job_index;

  task automatic on_scaling_done();
    string line;
    string want;
    string got;
    if (conceal_open) begin
      scaling_pending = 1'b0;
      return;
    end
    line = next_line("X");
    if (line.len() < 2002) begin
      return;
    end
    for (int k = 0; k < 1000; k++) begin
      want = line.substr(2 + 2 * k, 3 + 2 * k);
      got  = $sformatf("%02x", scaling_bytes[8*k +: 8]);
      if (want != got) begin
        $error("scaling list byte %0d is %s, expected %s", k, got, want);
        errors++;
        break;
      end
    end
    scaling_pending = 1'b0;
  endtask

  task automatic on_slice();
    longint v[$];
    longint l[$];
    string  line;
    ref_entry_t entry;
    int         grey_at;
    cur_slice = slice_param_t'(slice_words[$bits(slice_param_t)-1:0]);
    if (conceal_open) begin
      $error("slice segment inside a concealed picture");
      errors++;
    end
    if (scaling_pending) begin
      $error("slice before the picture's scaling lists");
      errors++;
    end
    line = next_line("S");
    split_ints(line, v);
    if (v.size() < 25) begin
      return;
    end
    check("segment_addr_ts", cur_slice.segment_addr_ts, v[1]);
    check("dependent", cur_slice.dependent, v[2]);
    check("slice_type", cur_slice.slice_type, v[3]);
    check("slice_qp", $signed(cur_slice.slice_qp), v[4]);
    check("slice_cb_qp_offset", cur_slice.slice_cb_qp_offset, v[5]);
    check("slice_cr_qp_offset", cur_slice.slice_cr_qp_offset, v[6]);
    check("sao_luma", cur_slice.sao_luma, v[7]);
    check("sao_chroma", cur_slice.sao_chroma, v[8]);
    check("deblocking_disabled", cur_slice.deblocking_disabled, v[9]);
    check("beta_offset_div2", cur_slice.beta_offset_div2, v[10]);
    check("tc_offset_div2", cur_slice.tc_offset_div2, v[11]);
    check("loop_filter_across_slices", cur_slice.loop_filter_across_slices, v[12]);
    check("temporal_mvp_enabled", cur_slice.temporal_mvp_enabled, v[13]);
    if (v[3] != 2) begin
      check("collocated_from_l0", cur_slice.collocated_from_l0, v[14]);
      check("collocated_ref_idx", cur_slice.collocated_ref_idx, v[15]);
      check("max_num_merge_cand", cur_slice.max_num_merge_cand, v[18]);
    end
    check("mvd_l1_zero", cur_slice.mvd_l1_zero, v[16]);
    check("cabac_init_type", cur_slice.cabac_init_type, v[17]);
    check("num_ref_idx_l0", cur_slice.num_ref_idx_l0, v[19]);
    check("num_ref_idx_l1", cur_slice.num_ref_idx_l1, v[20]);
    check("num_entry_points", cur_slice.num_entry_points, v[21]);
    if (v[21] != 0) begin
      check("offset_len_minus1", cur_slice.offset_len_minus1, v[22]);
    end
    check("end_addr_ts", cur_slice.end_addr_ts,
          end_addr_override.exists(slices_seen) ? end_addr_override[slices_seen] : v[23]);
    expected_data_bit.push_back(int'(v[24]));
    slice_nal.push_back(int'(cur_slice.nal_offset));
    slice_addr_bit.push_back(int'(cur_slice.addr_bit));
    for (int lst = 0; lst < 2; lst++) begin
      line = next_line("L");
      split_ints(line, l);
      for (int k = 0; k + 3 < listpoc.size(); k += 4) begin
        if (listpoc[k] == $signed(cur_pic.poc) && listpoc[k+1] == lst && listpoc[k+2] + 2 < l.size()) begin
          l[2 + listpoc[k+2]] = listpoc[k+3];
        end
      end
      for (int i = 0; i < int'(l[1]); i++) begin
        foreach (slot_note[cur_pic.job].ref_poc[k]) begin
          if (slot_note[cur_pic.job].ref_poc[k] == l[2 + i]) begin
            slot_note[cur_pic.job].ref_used[k] = 1'b1;
          end
        end
        entry = lst == 0 ? cur_slice.list0[i] : cur_slice.list1[i];
        grey_at = -1;
        for (int k = 0; k + 4 < greypoc.size(); k += 5) begin
          if (greypoc[k] == $signed(cur_pic.poc) && greypoc[k+1] == lst && greypoc[k+2] == i) begin
            grey_at = k;
          end
        end
        if (grey_at >= 0) begin
          check($sformatf("list %0d entry %0d grey", lst, i), entry.grey, 1);
          check($sformatf("list %0d entry %0d grey POC", lst, i), $signed(cur_pic.refs[entry.slot].poc),
                greypoc[grey_at+3]);
          check($sformatf("list %0d entry %0d grey long-term", lst, i), cur_pic.refs[entry.slot].long_term,
                greypoc[grey_at+4]);
        end else if (entry.grey) begin
          $error("list %0d entry %0d is grey, expected POC %0d", lst, i, l[2 + i]);
          errors++;
        end else begin
          check($sformatf("list %0d entry %0d POC", lst, i), $signed(cur_pic.refs[entry.slot].poc), l[2 + i]);
          if (!cur_pic.refs[entry.slot].valid) begin
            $error("list %0d entry %0d names slot %0d, which is not a reference", lst, i, entry.slot);
            errors++;
          end
        end
      end
    end
    while (exp_index < exp_lines.size() && exp_lines[exp_index].substr(0, 0) == "W") begin
      split_ints(next_line("W"), l);
      for (int k = 0; k < 8; k++) begin
        exp_weights.push_back(l[k]);
      end
    end
    split_ints(next_line("E"), l);
    for (int k = 1; k < l.size(); k++) begin
      exp_entries.push_back(l[k]);
    end
    if (slot_note[cur_pic.job].checked) begin
      exp_at_start[pic_key(int'(cur_pic.stream), $signed(cur_pic.poc))] = damage_known(slot_note[cur_pic.job]);
    end
    slices_seen++;
  endtask

  task automatic on_aux(input param_beat_t beat);
    weight_t w;
    int      found;
    case (beat.aux)
      AUX_SCALING: begin
        if (!scaling_pending) begin
          $error("scaling-list beat outside a picture's lists");
          errors++;
        end
        check("scaling beat index", beat.index, scaling_seen);
        scaling_bytes[64*scaling_seen +: 64] = beat.word;
        scaling_seen++;
        if (scaling_seen == 125) begin
          on_scaling_done();
        end
      end
      AUX_WEIGHT: begin
        w = weight_t'(beat.word[$bits(weight_t)-1:0]);
        found = 0;
        for (int k = 0; k < exp_weights.size(); k += 8) begin
          if (16 * exp_weights[k] + exp_weights[k+1] == beat.index) begin
            found = 1;
            check("luma_weight", w.luma_weight, exp_weights[k+2]);
            check("luma_offset", w.luma_offset, exp_weights[k+3]);
            check("cb_weight", w.cb_weight, exp_weights[k+4]);
            check("cb_offset", w.cb_offset, exp_weights[k+5]);
            check("cr_weight", w.cr_weight, exp_weights[k+6]);
            check("cr_offset", w.cr_offset, exp_weights[k+7]);
          end
        end
        if (!found) begin
          $error("unexpected weight beat %0d", beat.index);
          errors++;
        end
        weights_seen++;
      end
      default: begin
        if (entries_seen < exp_entries.size()) begin
          check($sformatf("entry point %0d", entries_seen), beat.word, exp_entries[entries_seen]);
        end
        entries_seen++;
      end
    endcase
  endtask

  int last_kind;

  always @(posedge i_clk) begin
    slice_ready <= $urandom_range(0, 99) < ready_pct;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && slice_valid && slice_ready) begin
      case (slice_rec.kind)
        K_PIC: begin
          if (slice_rec.beat.index == 0 && pic_open) begin
            $error("picture start before the previous picture's end");
            errors++;
          end
          pic_words[PARAM_W*slice_rec.beat.index +: PARAM_W] = slice_rec.beat.word;
          if (int'(slice_rec.beat.index) == PIC_PARAM_BEATS - 1) begin
            on_pic();
          end
        end
        K_SLICE: begin
          if (slice_rec.beat.index == 0) begin
            close_slice();
          end
          slice_words[PARAM_W*slice_rec.beat.index +: PARAM_W] = slice_rec.beat.word;
          if (int'(slice_rec.beat.index) == SLICE_PARAM_BEATS - 1) begin
            on_slice();
          end
        end
        K_AUX: begin
          on_aux(slice_rec.beat);
        end
        K_PIC_END: begin
          close_slice();
          if (!pic_open) begin
            $error("picture end without a picture");
            errors++;
          end
          pic_open = 1'b0;
          if (!conceal_open) begin
            pic_end_seen++;
          end
          conceal_open = 1'b0;
          if (info_open[cur_pic.job]) begin
            $error("picture end of job slot %0d before its second pic_info", cur_pic.job);
            errors++;
          end
          done_queue.push_back(int'(cur_pic.job));
          done_time.push_back(cycle + $urandom_range(done_min, done_max));
        end
        default: begin
          $error("unexpected record kind %0d on the slice stream", slice_rec.kind);
          errors++;
        end
      endcase
    end
  end

  // DPB slots as a host that keeps one buffer a slot sees them from pic_info: a picture takes a slot that no held
  // picture owns, and a release names only held slots
  bit slot_held[2][DPB_SIZE];

  task automatic check_slots(input int job_index, input pic_info_t info);
    int stream;
    stream = two_streams ? job_index % 2 : 0;
    if (job_index == 0 || (two_streams && job_index == 1) || (pass_jobs != 0 && job_index % pass_jobs == 0)) begin
      for (int s = 0; s < DPB_SIZE; s++) begin
        slot_held[stream][s] = 1'b0;
      end
    end
    check($sformatf("not-stored flag of job %0d", job_index), info.not_stored, unstored_jobs.exists(job_index));
    if (info.status != DONE_DECODED) begin
      return;
    end
    for (int s = 0; s < DPB_SIZE; s++) begin
      if (info.release_mask[s] && !slot_held[stream][s]) begin
        $error("job %0d releases DPB slot %0d, which holds no picture", job_index, s);
        errors++;
      end
      if (info.release_mask[s]) begin
        slot_held[stream][s] = 1'b0;
      end
    end
    if (info.not_stored) begin
      check($sformatf("DPB slot of job %0d, not stored", job_index), info.dpb_slot, 0);
      check($sformatf("release mask of job %0d, not stored", job_index), info.release_mask, 0);
    end else if (slot_held[stream][info.dpb_slot]) begin
      $error("job %0d takes DPB slot %0d, which a held picture owns", job_index, info.dpb_slot);
      errors++;
    end else begin
      slot_held[stream][info.dpb_slot] = 1'b1;
    end
  endtask

  // picture information and errors
  int info_cycle[16];
  int pic_infos;
  int pics_skipped;
  bit refused;
  int refusals;
  always @(posedge i_clk) begin
    if (i_rst_n && pic_info_valid && info_open[pic_info.job]) begin
      info_open[pic_info.job] = 1'b0;
      check("status of the second pic_info", pic_info.status, DONE_DECODED);
      check("POC of the second pic_info", pic_info.poc, info_poc_first[pic_info.job]);
      if (info_uses_damaged[pic_info.job] && !pic_info.uses_damaged_ref) begin
        $error("job %0d: the damage of the first pic_info is lost in the second", pic_info.job);
        errors++;
      end
      info_uses_damaged[pic_info.job] = pic_info.uses_damaged_ref;
      info_ref_jobs[pic_info.job]     = pic_info.ref_jobs;
    end else if (i_rst_n && pic_info_valid) begin
      info_open[pic_info.job]         = pic_info.status == DONE_DECODED;
      info_poc_first[pic_info.job]    = pic_info.poc;
      info_uses_damaged[pic_info.job] = pic_info.uses_damaged_ref;
      info_ref_jobs[pic_info.job]     = pic_info.ref_jobs;
      info_cycle[pic_info.job]        = cycle;
      slot_job_index[pic_info.job]    = pic_infos;
      check_slots(pic_infos, pic_info);
      if (pic_info.status == DONE_DECODED) begin
        info_jobs.push_back(pic_infos);
        info_pocs.push_back($signed(pic_info.poc));
      end
      if (conceal_poc.exists(pic_infos)) begin
        check("pic_info POC of the concealed picture", $signed(pic_info.poc), conceal_poc[pic_infos]);
        check("concealed picture marked as using a damaged reference", pic_info.uses_damaged_ref, 1);
      end
      if (refused) begin
        if (pic_info.status != DONE_NO_PICTURE) begin
          $error("job %0d of a refused stream has status %0d", pic_infos, pic_info.status);
          errors++;
        end
      end else if (pic_info.status == DONE_SKIPPED) begin
        pics_skipped++;
      end else if (job_status.exists(pic_infos)) begin
        check($sformatf("pic_info status of job %0d", pic_infos), pic_info.status, job_status[pic_infos]);
      end else if (pic_info.status != DONE_DECODED) begin
        $error("job %0d completes without a picture (status %0d)", pic_info.job, pic_info.status);
        errors++;
      end
      pic_infos++;
    end
    if (i_rst_n && err_valid && refused) begin
      if (err.err_class == ERR_UNSUPPORTED) begin
        refusals++;
      end else if (err.err_class != ERR_PARAM_SET) begin
        $error("error event class %0d in a refused stream", err.err_class);
        errors++;
      end
    end else if (i_rst_n && err_valid) begin
      if (exp_errors.size() != 0 && exp_errors[0] == int'(err.err_class)) begin
        void'(exp_errors.pop_front());
        if (exp_error_bits[0] >= 0) begin
          check("error event bit offset", int'(err.bit_offset), exp_error_bits[0]);
        end
        if (exp_error_slices[0] >= 0) begin
          check("error event slice address", int'(err.slice_addr), exp_error_slices[0]);
          check("error event CTU address", int'(err.ctb_addr), exp_error_ctus[0]);
        end
        if (exp_error_nals[0] >= 0) begin
          check("error event NAL offset", int'(err.nal_offset), nal_offset[exp_error_nals[0]]);
        end
        if (exp_error_details[0] >= 0) begin
          check("error event detail", int'(err.detail), exp_error_details[0]);
        end
        void'(exp_error_bits.pop_front());
        void'(exp_error_slices.pop_front());
        void'(exp_error_ctus.pop_front());
        void'(exp_error_nals.pop_front());
        void'(exp_error_details.pop_front());
        $display("expected error event class %0d detail %0d at NAL offset %0d bit %0d, slice %0d CTU %0d",
                 err.err_class, err.detail, err.nal_offset, err.bit_offset, err.slice_addr, err.ctb_addr);
      end else begin
        $error("error event class %0d detail %0d at NAL offset %0d bit %0d, slice %0d CTU %0d", err.err_class,
               err.detail, err.nal_offset, err.bit_offset, err.slice_addr, err.ctb_addr);
        errors++;
      end
    end
  end

  // +poc_check: one POC pulse per job, from its picture's first slice segment, ahead of the REF_MISSING
  // event of that header, with the POC that the picture line of the stream gives
  bit     poc_check;
  bit     poc_in_job[16];
  int     poc_got_job[$];
  longint poc_got[$];
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (poc_in_job[k]) poc_in_job[k] = 1'b0;
    end else if (poc_check) begin
      if (job_valid && job_ready) begin
        poc_in_job[job.job] = 1'b0;
      end
      if (poc_valid) begin
        if (poc_in_job[poc_out.job]) begin
          $error("cycle %0d: second POC pulse for job slot %0d", cycle, poc_out.job);
          errors++;
        end
        poc_in_job[poc_out.job] = 1'b1;
        poc_got_job.push_back(int'(poc_out.job));
        poc_got.push_back($signed(poc_out.poc));
      end
      if (err_valid && err.err_class == ERR_REF_MISSING && !poc_in_job[err.job]) begin
        $error("cycle %0d: REF_MISSING of job slot %0d ahead of its POC", cycle, err.job);
        errors++;
      end
    end
  end

  // every job with a VCL NAL unit carries one picture, in the order of the picture lines
  task automatic check_pocs();
    int     want_job[$];
    longint want_poc[$];
    longint v[$];
    foreach (job_first[j]) begin
      for (int k = 0; k < job_count[j]; k++) begin
        if (is_vcl((rbsp[nal_start[job_first[j] + k]] >> 1) & 8'h3f)) begin
          want_job.push_back(j % 16);
          break;
        end
      end
    end
    foreach (exp_lines[i]) begin
      if (exp_lines[i].substr(0, 0) == "P") begin
        split_ints(exp_lines[i], v);
        want_poc.push_back(v[0]);
      end
    end
    check("pictures of the stream", want_poc.size(), want_job.size());
    check("POC pulses", poc_got.size(), want_poc.size());
    for (int k = 0; k < poc_got.size() && k < want_poc.size() && k < want_job.size(); k++) begin
      check($sformatf("POC pulse %0d job slot", k), poc_got_job[k], want_job[k]);
      check($sformatf("POC pulse %0d POC", k), poc_got[k], want_poc[k]);
    end
  endtask

  // run

  int reset_at;
  bit two_streams;

  // +two_streams: every access unit is played as a job of stream 0 and then of stream 1
  task automatic make_two_streams();
    int     first[$];
    int     count[$];
    string  lines[$];
    string  block[$];
    foreach (job_first[j]) begin
      first.push_back(job_first[j]);
      first.push_back(job_first[j]);
      count.push_back(job_count[j]);
      count.push_back(job_count[j]);
    end
    job_first = first;
    job_count = count;
    foreach (exp_lines[i]) begin
      if (exp_lines[i].substr(0, 0) == "P" || exp_lines[i].substr(0, 0) == "K") begin
        foreach (block[k]) lines.push_back(block[k]);
        foreach (block[k]) lines.push_back(block[k]);
        block.delete();
      end
      if (exp_lines[i].substr(0, 0) == "K") begin
        longint k[$];
        split_ints(exp_lines[i], k);
        lines.push_back($sformatf("K %0d", 2 * k[0]));
      end else begin
        block.push_back(exp_lines[i]);
      end
    end
    exp_lines = lines;
  endtask

  // +repeat=N: the clip is played N times on its stream, each pass starting a new sequence
  int pass_jobs;

  task automatic make_repeat(input int passes);
    int     first[$];
    int     count[$];
    string  lines[$];
    longint k[$];
    pass_jobs = job_first.size();
    for (int p = 0; p < passes; p++) begin
      foreach (job_first[j]) begin
        first.push_back(job_first[j]);
        count.push_back(job_count[j]);
      end
      foreach (exp_lines[i]) begin
        if (exp_lines[i].substr(0, 0) != "K") begin
          lines.push_back(exp_lines[i]);
        end else if (p == passes - 1) begin
          split_ints(exp_lines[i], k);
          lines.push_back($sformatf("K %0d", passes * k[0]));
        end
      end
    end
    job_first = first;
    job_count = count;
    exp_lines = lines;
  endtask

  // the memory keeps its contents across a reset, everything in flight is dropped with the bus
  task automatic restart_checks();
    exp_index = 0;
    pics_seen = 0;
    slices_seen = 0;
    pic_end_seen = 0;
    pic_infos = 0;
    pics_skipped = 0;
    jobs_done = 0;
    pic_open = 1'b0;
    conceal_open = 1'b0;
    scaling_pending = 1'b0;
    weights_seen = 0;
    entries_seen = 0;
    exp_weights.delete();
    exp_entries.delete();
    info_jobs.delete();
    info_pocs.delete();
    handover_bit.delete();
    handover_nal.delete();
    handover_addr.delete();
    expected_data_bit.delete();
    slice_nal.delete();
    slice_addr_bit.delete();
    exp_pic_poc.delete();
    poc_got.delete();
    poc_got_job.delete();
    done_queue.delete();
    done_time.delete();
    rd_pending.delete();
    rd_time.delete();
    wr_pending.delete();
    rsp_time.delete();
    write_rsp_outstanding = 0;
    ack_queue.delete();
    ack_time.delete();
    id_held.delete();
    foreach (slot_note[k]) begin
      slot_note[k].checked = 1'b0;
      info_open[k] = 1'b0;
    end
    foreach (slot_held[st, s]) begin
      slot_held[st][s] = 1'b0;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    jobs_done = 0;
    pic_open = 1'b0;
    if ($value$plusargs("gen=%s", gen_name)) begin
      if ($system("python3 ../../dv/hdr/gen_streams.py gen") != 0) begin
        $error("directed streams could not be made");
        $display("TEST FAILED");
        $finish;
      end
      clip = {"gen/", gen_name, ".hevc"};
      exp_path = {"gen/", gen_name, ".exp"};
      if ($system($sformatf("../../dv/hdr/expect.sh gen/%s.ref.hevc %s", gen_name, exp_path)) != 0) begin
        $error("expected values could not be made for %s", gen_name);
        $display("TEST FAILED");
        $finish;
      end
      load_adjustments({"gen/", gen_name, ".adj"});
    end else if (!$value$plusargs("clip=%s", clip)) begin
      $error("no +clip");
    end
    if (exp_path == "" && !$value$plusargs("exp=%s", exp_path)) begin
      exp_path = {clip.substr(clip.len() - 1 < 0 ? 0 : 0, clip.len() - 1), ".exp"};
      for (int k = clip.len() - 1; k >= 0; k--) begin
        if (clip[k] == "/") begin
          exp_path = {clip.substr(k + 1, clip.len() - 1), ".exp"};
          break;
        end
      end
      if ($system($sformatf("../../dv/hdr/expect.sh %s %s", clip, exp_path)) != 0) begin
        $error("expected values could not be made for %s", clip);
        $display("TEST FAILED");
        $finish;
      end
    end
    if (!$value$plusargs("ready=%d", ready_pct)) begin
      ready_pct = 70;
    end
    if (!$value$plusargs("ack_delay=%d", ack_delay)) begin
      ack_delay = 200;
    end
    // +damage=A,B,...: the completions of these jobs report a concealed CTU
    begin
      string list;
      int    value;
      int    pos;
      if ($value$plusargs("damage=%s", list)) begin
        pos = 0;
        for (int k = 0; k <= list.len(); k++) begin
          if (k == list.len() || list[k] == ",") begin
            value = list.substr(pos, k - 1).atoi();
            damage_jobs.push_back(value);
            pos = k + 1;
          end
        end
      end
    end
    damage_check = $test$plusargs("damage_check");
    if (!$value$plusargs("done_min=%d", done_min)) begin
      done_min = 10;
    end
    if (!$value$plusargs("done_max=%d", done_max)) begin
      done_max = 400;
    end
    load_clip();
    load_expected();
    if ($test$plusargs("two_streams")) begin
      two_streams = 1'b1;
      make_two_streams();
    end
    begin
      int passes;
      if ($value$plusargs("repeat=%d", passes)) begin
        make_repeat(passes);
      end
    end
    // +refused: the build does not support the stream, so nothing but refusals may come out
    if ($test$plusargs("refused")) begin
      refused = 1'b1;
      exp_lines.delete();
      exp_lines.push_back("K 0");
    end
    poc_check = $test$plusargs("poc_check");
    if (!$value$plusargs("kill_done=%d", kill_done)) begin
      kill_done = -1;
    end
    if (kill_done >= 0 && kill_done + 16 >= job_first.size()) begin
      $error("+kill_done=%0d needs a job in the same slot after it", kill_done);
      errors++;
    end
    if ($test$plusargs("kill_in_header")) begin
      kill_in_header = 1'b1;
      for (int k = 0; k < job_count[job_first.size() - 1]; k++) begin
        if (cut_nal < 0 && is_vcl((rbsp[nal_start[job_first[job_first.size() - 1] + k]] >> 1) & 8'h3f)) begin
          cut_nal = job_first[job_first.size() - 1] + k;
        end
      end
      job_status[job_first.size() - 1] = DONE_NO_PICTURE;
      drop_pics.push_back(job_first.size() - 1);
    end
    if ($test$plusargs("kill_last")) begin
      kill_last = 1'b1;
      if (job_first.size() > 16) begin
        $error("+kill_last needs a clip of at most 16 jobs");
        errors++;
      end
      job_status[job_first.size() - 1] = 1;
      drop_pics.push_back(job_first.size() - 1);
    end
    apply_drops();
    build_lookahead();
    i_rst_n = 1'b0;
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    // reset in mid-traffic: the whole stream is played again from its start afterwards
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      while (cycle < reset_at) begin
        @(posedge i_clk);
        cycle++;
      end
      if (jobs_done >= job_first.size()) begin
        $error("reset at cycle %0d is not in mid-traffic (%0d jobs done)", reset_at, jobs_done);
        errors++;
      end
      $display("reset at cycle %0d after %0d jobs", cycle, jobs_done);
      i_rst_n <= 1'b0;
      @(posedge i_clk);
      restart_checks();
      repeat (3) @(posedge i_clk);
      i_rst_n <= 1'b1;
    end
    while (jobs_done < job_first.size() && cycle < MAX_CYCLES) begin
      @(posedge i_clk);
      cycle++;
    end
    while (done_queue.size() != 0 && cycle < MAX_CYCLES) begin
      @(posedge i_clk);
      cycle++;
    end
    repeat (50) @(posedge i_clk);
    if (cycle >= MAX_CYCLES) begin
      $error("watchdog: %0d of %0d jobs finished after %0d cycles", jobs_done, job_first.size(), cycle);
      errors++;
    end
    close_slice();
    begin
      longint k[$];
      split_ints(next_line("K"), k);
      check("skipped pictures", pics_skipped, k.size() != 0 ? k[0] : -1);
    end
    check("expected error events left", exp_errors.size(), 0);
    if (poc_check) begin
      check_pocs();
    end
    if (kill_in_header && !cut_done) begin
      $error("the killed job's data was never cut");
      errors++;
    end
    if (kill_last && !kill_last_sent) begin
      $error("the last job was not killed before it started");
      errors++;
    end
    if (kill_done >= 0 && !kill_done_sent) begin
      $error("job %0d was never killed", kill_done);
      errors++;
    end
    if ($test$plusargs("expect_reuse") && reuses == 0) begin
      $error("no picture number was used twice in %0d pictures", ids_allocated);
      errors++;
    end
    if ($test$plusargs("expect_damage_by_dpb") && damage_by_dpb == 0) begin
      $error("no picture took its damage from a DPB flag");
      errors++;
    end
    if ($test$plusargs("expect_damage_in_flight") && damage_by_flight == 0) begin
      $error("no picture took its damage from a reference in flight");
      errors++;
    end
    if (damage_check && damaged_pictures <= damage_jobs.size()) begin
      $error("%0d damaged pictures: damage did not spread to any picture", damaged_pictures);
      errors++;
    end
    if (refused && refusals == 0) begin
      $error("the stream was not refused");
      errors++;
    end
    check("pictures", pics_seen, exp_pic_poc.size());
    check("picture ends", pic_end_seen, pics_seen);
    check("pic_info records", pic_infos, job_first.size());
    check("expected lines used", exp_index, exp_lines.size());
    check("handovers", handover_bit.size(), expected_data_bit.size());
    for (int k = 0; k < handover_bit.size() && k < expected_data_bit.size(); k++) begin
      check($sformatf("slice %0d data start bit", k), handover_bit[k], expected_data_bit[k]);
      check($sformatf("slice %0d NAL unit offset", k), slice_nal[k], handover_nal[k]);
      // the address follows dependent_slice_segment_flag when the PPS enables dependent segments
      if (slice_addr_bit[k] != handover_addr[k] + 1) begin
        check($sformatf("slice %0d slice_segment_address bit", k), slice_addr_bit[k], handover_addr[k]);
      end
    end
    $display("%0d jobs, %0d pictures, %0d slice segments, %0d parameter-set reads, %0d writes, %0d cycles",
             jobs_done, pics_seen, slices_seen, reads_issued, writes_issued, cycle);
    $display("%0d picture numbers handed out, %0d of them again after a release, %0d damaged pictures",
             ids_allocated, reuses, damaged_pictures);
    $display("damage taken from a DPB flag %0d times, from a reference in flight %0d times", damage_by_dpb,
             damage_by_flight);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule
