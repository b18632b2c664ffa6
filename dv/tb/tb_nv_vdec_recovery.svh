  // these tests commit and collect their jobs themselves rather than through the clip driver, so an access unit
  // can be repeated, killed or damaged on purpose

  localparam int unsigned SRC_INTER        = 7;
  localparam int unsigned LIMIT_DETAIL     = 2;
  localparam int unsigned RECOVERY_CTB     = 16;
  localparam int unsigned MID_GREY         = 128;
  // the job limit checks one job slot a cycle, so an expiry is seen about 20 cycles after it happens; a job whose
  // limit falls this far before its end must have expired
  localparam int unsigned EXPIRY_SEEN      = 32;
  localparam int unsigned RECORDS_SETTLE   = 500;

  comp_rec_t recovery_done [int];

  // one access unit of clip c as a job of its own, with buffers of its own
  task automatic recovery_submit(input int unsigned c, input int unsigned unit, input int unsigned stream,
                                 input int unsigned flags, output int unsigned index); /*verilator no_inline_task*/
    host_job_t job;
    job.clip = c;
    job.unit = unit;
    job.tag = u_jobs.next_tag;
    u_jobs.next_tag = (u_jobs.next_tag + 1) & 32'hffff;
    job.stream = stream;
    job.flags = flags;
    job.expect_status = DONE_DECODED;
    job.expect_clean = 1'b0;
    job.injected = 1'b0;
    job.model_damaged = 1'b0;
    job.done_cycle = 0;
    job.desc = u_jobs.place_bitstream(c, u_jobs.au_first[c][unit], u_jobs.au_last[c][unit]);
    u_jobs.place_buffers(job, u_jobs.clip_coded_width[c], u_jobs.clip_coded_height[c], u_jobs.clip_depth[c]);
    index = u_jobs.jobs.size();
    u_mem.add_window(job.luma, job.luma + longint'(job.pitch) * job.max_height, int'(index), 16'h0001);
    u_mem.add_window(job.chroma, job.chroma + longint'(job.pitch) * job.max_height / 2, int'(index), 16'h0001);
    u_mem.add_window(job.mf, job.mf + u_jobs.mf_bytes(job), int'(index), 16'h0002);
    u_mem.add_copy_buffer(int'(index), job.ref_copy, job.ref_luma_size, job.ref_chroma_size, job.pitch);
    u_mem.add_output_buffer(job.luma, job.luma + longint'(job.pitch) * job.max_height);
    u_mem.add_output_buffer(job.chroma, job.chroma + longint'(job.pitch) * job.max_height / 2);
    u_jobs.commit(job);
    u_jobs.jobs.push_back(job);
  endtask

  // pops every record held; completions are kept by job
  task automatic recovery_poll(); /*verilator no_inline_task*/
    logic [31:0] status;
    read_reg(REG_STATUS, status);
    for (int unsigned i = 0; i < status[22:16]; i++) begin
      err_rec_t rec;
      u_jobs.read_error(rec);
      u_jobs.error_log.push_back(rec);
      $display("[%0d] error record: class %s stream %0d tag %h poc %0d slice %0d ctu %0d nal %0d bit %0d detail %0d source %0d",
               cycle, class_name(rec.err_class), rec.stream, rec.tag, rec.poc, rec.slice_addr, rec.ctu_addr,
               rec.nal_offset, rec.bit_offset, rec.detail, rec.source);
    end
    for (int unsigned i = 0; i < status[12:8]; i++) begin
      comp_rec_t rec;
      int job;
      u_jobs.read_completion(rec);
      u_jobs.completions.push_back(rec);
      job = u_jobs.job_of_tag(rec.tag);
      $display("[%0d] completion: tag %h stream %0d status %0d damaged %0d poc %0d errors %0d concealed %0d cycles %0d",
               cycle, rec.tag, rec.stream, rec.status, rec.damaged, rec.poc, rec.errors, rec.concealed, rec.cycles);
      if (job < 0) fail($sformatf("completion with tag %h, which no job carries", rec.tag));
      else if (recovery_done.exists(job)) fail($sformatf("second completion for tag %h", rec.tag));
      else begin
        recovery_done[job] = rec;
        u_jobs.jobs[job].done_cycle = cycle;
        if (rec.stream != u_jobs.jobs[job].stream)
          fail($sformatf("tag %h completes on stream %0d, the job's stream is %0d", rec.tag, rec.stream,
                         u_jobs.jobs[job].stream));
      end
    end
  endtask

  task automatic recovery_wait(input int unsigned index, input longint unsigned budget); /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!recovery_done.exists(index) && cycle - start < budget) begin
      recovery_poll();
      if (!recovery_done.exists(index)) wait_cycles(16);
    end
    if (!recovery_done.exists(index))
      fail($sformatf("tag %h: no completion within %0d cycles", u_jobs.jobs[index].tag, budget));
  endtask

  // records that trail a completion are collected before a job's records are counted
  task automatic recovery_settle(); /*verilator no_inline_task*/
    wait_cycles(RECORDS_SETTLE);
    recovery_poll();
  endtask

  function automatic void recovery_records(input int unsigned index, output err_rec_t records [$]);
    records.delete();
    foreach (u_jobs.error_log[i]) if (u_jobs.error_log[i].tag == u_jobs.jobs[index].tag) records.push_back(u_jobs.error_log[i]);
  endfunction

  function automatic string record_text(input err_rec_t rec);
    return $sformatf("%s source %0d detail %0d stream %0d CTU %0d NAL %0d bit %0d", class_name(rec.err_class),
                     rec.source, rec.detail, rec.stream, rec.ctu_addr, rec.nal_offset, rec.bit_offset);
  endfunction

  task automatic recovery_no_drops(); /*verilator no_inline_task*/
    logic [31:0] dropped;
    read_reg(REG_ERR_DROPPED, dropped);
    if (dropped != 0) fail($sformatf("ERR_DROPPED %0d, so the records cannot be counted", dropped));
  endtask

  function automatic void recovery_known_tags();
    foreach (u_jobs.error_log[i])
      if (u_jobs.job_of_tag(u_jobs.error_log[i].tag) < 0)
        fail($sformatf("record %s names tag %h, which no job carries", record_text(u_jobs.error_log[i]),
                       u_jobs.error_log[i].tag));
  endfunction

  // one sample of the job's picture and of ffmpeg's picture of the same output index (yuv420p, 8 bits)
  function automatic void recovery_sample(input int unsigned index, input int unsigned frame, input int unsigned plane,
                                          input int unsigned x, input int unsigned y, output int unsigned seen,
                                          output int unsigned want);
    host_job_t job = u_jobs.jobs[index];
    int unsigned c = job.clip;
    int unsigned width = u_jobs.clip_width[c];
    int unsigned height = u_jobs.clip_height[c];
    int unsigned cw = (width + 1) / 2;
    int unsigned ch = (height + 1) / 2;
    longint unsigned base = longint'(frame) * (width * height + 2 * cw * ch);
    if (plane == 0) begin
      seen = u_mem.peek(job.luma + longint'(y) * job.pitch + x);
      base += longint'(y) * width + x;
    end else begin
      seen = u_mem.peek(job.chroma + longint'(y) * job.pitch + 2 * x + plane - 1);
      base += longint'(width * height + (plane - 1) * cw * ch) + longint'(y) * cw + x;
    end
    want = base < u_jobs.clip_ref[c].size() ? u_jobs.clip_ref[c][base] : 32'hffff_ffff;
  endfunction

  function automatic int unsigned recovery_mismatches(input int unsigned index, input int unsigned frame,
                                                      output string first_bad);
    int unsigned c = u_jobs.jobs[index].clip;
    int unsigned count = 0;
    first_bad = "";
    for (int unsigned plane = 0; plane < 3; plane++) begin
      int unsigned pw = plane == 0 ? u_jobs.clip_width[c] : (u_jobs.clip_width[c] + 1) / 2;
      int unsigned ph = plane == 0 ? u_jobs.clip_height[c] : (u_jobs.clip_height[c] + 1) / 2;
      for (int unsigned y = 0; y < ph; y++)
        for (int unsigned x = 0; x < pw; x++) begin
          int unsigned seen;
          int unsigned want;
          recovery_sample(index, frame, plane, x, y, seen, want);
          if (seen != want) begin
            if (count == 0) first_bad = $sformatf("plane %0d x %0d y %0d: ffmpeg has %0d, seen %0d", plane, x, y, want,
                                                  seen);
            count++;
          end
        end
    end
    return count;
  endfunction

  // each 16x16 CTU is either ffmpeg's or mid-grey in every plane; for pictures without loop filtering only
  function automatic void recovery_ctus(input int unsigned index, input int unsigned frame, output int unsigned decoded,
                                        output int unsigned grey, output int unsigned other);
    int unsigned c = u_jobs.jobs[index].clip;
    int unsigned width = u_jobs.clip_width[c];
    int unsigned height = u_jobs.clip_height[c];
    decoded = 0;
    grey = 0;
    other = 0;
    for (int unsigned cy = 0; cy < height; cy += RECOVERY_CTB)
      for (int unsigned cx = 0; cx < width; cx += RECOVERY_CTB) begin
        bit same = 1'b1;
        bit flat = 1'b1;
        for (int unsigned plane = 0; plane < 3; plane++) begin
          int unsigned step = plane == 0 ? 1 : 2;
          for (int unsigned y = cy / step; y < (cy + RECOVERY_CTB) / step && y < (height + step - 1) / step; y++)
            for (int unsigned x = cx / step; x < (cx + RECOVERY_CTB) / step && x < (width + step - 1) / step; x++) begin
              int unsigned seen;
              int unsigned want;
              recovery_sample(index, frame, plane, x, y, seen, want);
              if (seen != want) same = 1'b0;
              if (seen != MID_GREY) flat = 1'b0;
            end
        end
        if (same) decoded++;
        else if (flat) grey++;
        else other++;
      end
  endfunction

  // every byte of the coded picture written exactly once; written is clear when no byte was written at all
  task automatic recovery_written(input int unsigned index, output bit written, output bit once); /*verilator no_inline_task*/
    host_job_t job = u_jobs.jobs[index];
    int unsigned c = job.clip;
    int unsigned width = u_jobs.clip_coded_width[c];
    int unsigned height = u_jobs.clip_coded_height[c];
    int unsigned missing [2];
    int unsigned repeated [2];
    u_mem.take_hits(job.luma, width, height, job.pitch, missing[0], repeated[0]);
    u_mem.take_hits(job.chroma, ((width + 1) / 2) * 2, (height + 1) / 2, job.pitch, missing[1], repeated[1]);
    written = missing[0] + missing[1] < width * height + ((width + 1) / 2) * 2 * ((height + 1) / 2);
    once = missing[0] == 0 && missing[1] == 0 && repeated[0] == 0 && repeated[1] == 0;
    if (written && !once)
      fail($sformatf("tag %h: %0d luma and %0d chroma bytes never written, %0d and %0d written more than once",
                     job.tag, missing[0], missing[1], repeated[0], repeated[1]));
    if (written) begin
      string copy_fault;
      int unsigned copy_faults = u_mem.take_copy(int'(index), width * (u_jobs.clip_depth[c] > 8 ? 2 : 1), height,
                                                 copy_fault);
      if (copy_faults != 0)
        fail($sformatf("tag %h: %0d faults in the bursts of the reference copy, the first: %s", job.tag, copy_faults,
                       copy_fault));
    end
  endtask

  // a job that decoded cleanly: no record, not damaged, ffmpeg's picture
  task automatic recovery_expect_clean(input int unsigned index, input int unsigned frame, input string what); /*verilator no_inline_task*/
    comp_rec_t rec = recovery_done[index];
    err_rec_t records [$];
    bit written;
    bit once;
    string first_bad;
    int unsigned bad;
    recovery_records(index, records);
    recovery_written(index, written, once);
    if (rec.status != DONE_DECODED || rec.damaged || rec.errors != 0 || rec.concealed != 0 || records.size() != 0)
      fail($sformatf("%s tag %h: status %0d damaged %0d, %0d errors, %0d concealed CTUs, %0d records; expected a clean decode",
                     what, rec.tag, rec.status, rec.damaged, rec.errors, rec.concealed, records.size()));
    bad = recovery_mismatches(index, frame, first_bad);
    if (bad != 0) fail($sformatf("%s tag %h: %0d samples differ from ffmpeg's picture %0d, first at %s", what, rec.tag,
                                 bad, frame, first_bad));
  endtask

  // write errors of every buffer of a picture: each failing burst gives one BUS record of nv_axi, and the
  // completion counts every record of its job
  task automatic test_count_write_errors(); /*verilator no_inline_task*/
    localparam int unsigned REGIONS = 6;
    string names [2] = '{"writer_pcm_idr", "writer_pcm_segments"};
    string region_name [REGIONS] = '{"no", "reference-copy luma", "reference-copy CbCr", "luma", "chroma",
                                     "motion-field"};
    int unsigned clips [2];
    int unsigned job_of [$];
    int shot_of [$];
    int unsigned region_of [$];
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    foreach (names[k]) u_jobs.load_clip(names[k], 0, 1'b1, clips[k]);
    foreach (clips[k]) begin
      for (int unsigned region = 0; region < REGIONS; region++) begin
        int unsigned index;
        host_job_t job;
        int shot = -1;
        recovery_submit(clips[k], 0, 0, 32'h1, index);
        job = u_jobs.jobs[index];
        case (region)
          1: shot = u_mem.add_shot(job.ref_copy, job.ref_copy + job.ref_luma_size, 1'b0, 0, 0, 1000, 2'(RESP_SLVERR));
          2: shot = u_mem.add_shot(job.ref_copy + job.ref_luma_size,
                                   job.ref_copy + job.ref_luma_size + job.ref_chroma_size, 1'b0, 0, 0, 1000,
                                   2'(RESP_SLVERR));
          3: shot = u_mem.add_shot(job.luma, job.luma + longint'(job.pitch) * job.max_height, 1'b0, 0, 0, 1000,
                                   2'(RESP_SLVERR));
          4: shot = u_mem.add_shot(job.chroma, job.chroma + longint'(job.pitch) * job.max_height / 2, 1'b0, 0, 0, 1000,
                                   2'(RESP_DECERR));
          5: shot = u_mem.add_shot(job.mf, job.mf + u_jobs.mf_bytes(job), 1'b0, 1, 1, 1000, 2'(RESP_SLVERR));
          default: ;
        endcase
        job_of.push_back(index);
        shot_of.push_back(shot);
        region_of.push_back(region);
      end
    end
    foreach (job_of[i]) recovery_wait(job_of[i], 400000);
    recovery_settle();
    recovery_no_drops();
    recovery_known_tags();
    foreach (job_of[i]) begin
      int unsigned index = job_of[i];
      comp_rec_t rec;
      err_rec_t records [$];
      int unsigned failing = shot_of[i] >= 0 ? u_mem.shots[shot_of[i]].hits : 0;
      string what = $sformatf("%s with %s write errors", u_jobs.clip_name[u_jobs.jobs[index].clip],
                              region_name[region_of[i]]);
      if (!recovery_done.exists(index)) continue;
      rec = recovery_done[index];
      recovery_records(index, records);
      $display("%s (tag %h): %0d failing bursts, %0d records, COMP_W6 counts %0d", what, rec.tag, failing,
               records.size(), rec.errors);
      if (region_of[i] != 0 && failing == 0) fail($sformatf("%s: the memory answered no burst with an error", what));
      if (rec.status != DONE_DECODED)
        fail($sformatf("%s tag %h: status %0d, expected decoded", what, rec.tag, rec.status));
      foreach (records[r])
        if (records[r].err_class != ERR_BUS || records[r].source != SRC_AXI || records[r].stream != 0)
          fail($sformatf("%s tag %h: record %s, expected BUS from nv_axi (source 0) on stream 0", what, rec.tag,
                         record_text(records[r])));
      if (records.size() != failing)
        fail($sformatf("%s tag %h: %0d records for %0d failing write bursts, expected one each", what, rec.tag,
                       records.size(), failing));
      if (rec.errors != records.size())
        fail($sformatf("%s tag %h: COMP_W6 counts %0d errors, %0d records name the job", what, rec.tag, rec.errors,
                       records.size()));
      if (region_of[i] == 0) recovery_expect_clean(index, 0, what);
    end
  endtask

  // one job of the sweep against the limit it ran under
  task automatic check_limit_job(input int unsigned index, input int unsigned limit, input int unsigned shortest,
                                 input int unsigned stream); /*verilator no_inline_task*/
    comp_rec_t rec;
    err_rec_t records [$];
    bit written;
    bit once;
    if (!recovery_done.exists(index)) return;
    rec = recovery_done[index];
    recovery_records(index, records);
    $display("JOB_LIMIT %0d (%0d before the shortest run): status %0d, %0d records, COMP_W6 counts %0d, COMP_W7 %0d",
             limit, int'(shortest) - int'(limit), rec.status, records.size(), rec.errors, rec.cycles);
    foreach (records[r])
      if (records[r].err_class != ERR_WATCHDOG || records[r].source != SRC_JOB_LIMIT ||
          records[r].detail != LIMIT_DETAIL || records[r].stream != stream)
        fail($sformatf("JOB_LIMIT %0d tag %h: record %s, expected only the job limit's WATCHDOG (source 12, detail 2)",
                       limit, rec.tag, record_text(records[r])));
    if (records.size() > 1)
      fail($sformatf("JOB_LIMIT %0d tag %h: %0d records, a job expires once", limit, rec.tag, records.size()));
    if (rec.errors != records.size())
      fail($sformatf("JOB_LIMIT %0d tag %h: COMP_W6 counts %0d errors, %0d records name the job", limit, rec.tag,
                     rec.errors, records.size()));
    if (limit + EXPIRY_SEEN <= rec.cycles && records.size() == 0)
      fail($sformatf("JOB_LIMIT %0d tag %h: no WATCHDOG record for a job that ran %0d cycles", limit, rec.tag,
                     rec.cycles));
    if (limit >= rec.cycles && records.size() != 0)
      fail($sformatf("JOB_LIMIT %0d tag %h: a WATCHDOG record, though the job completed within its limit, in %0d cycles",
                     limit, rec.tag, rec.cycles));
    if (rec.status == DONE_ABORTED) begin
      int unsigned decoded;
      int unsigned grey;
      int unsigned other;
      recovery_written(index, written, once);
      if (written) recovery_ctus(index, 0, decoded, grey, other);
      else begin
        decoded = 0;
        grey = 0;
        other = 0;
      end
      if (records.size() == 0) fail($sformatf("JOB_LIMIT %0d tag %h: aborted without a record", limit, rec.tag));
      if (other != 0 || grey != rec.concealed || rec.damaged != (grey != 0))
        fail($sformatf("JOB_LIMIT %0d tag %h: %0d CTUs decoded, %0d grey and %0d neither; %0d concealed, damaged %0d",
                       limit, rec.tag, decoded, grey, other, rec.concealed, rec.damaged));
    end else if (rec.status == DONE_DECODED) begin
      string first_bad;
      int unsigned bad = recovery_mismatches(index, 0, first_bad);
      recovery_written(index, written, once);
      if (rec.damaged || rec.concealed != 0 || bad != 0)
        fail($sformatf("JOB_LIMIT %0d tag %h: decoded with damaged %0d, %0d concealed CTUs and %0d samples unlike ffmpeg's",
                       limit, rec.tag, rec.damaged, rec.concealed, bad));
    end else begin
      fail($sformatf("JOB_LIMIT %0d tag %h: status %0d", limit, rec.tag, rec.status));
    end
  endtask

  // JOB_LIMIT swept over the last cycles of a job: a job expires once while it has not finished, and its
  // completion counts the record
  task automatic test_count_limit_sweep(); /*verilator no_inline_task*/
    int unsigned c;
    int unsigned shortest = 0;
    int unsigned longest = 0;
    int unsigned first_limit;
    int unsigned last_limit;
    int unsigned margin = 40;
    int unsigned queued = 1;
    void'($value$plusargs("sweep_margin=%d", margin));
    void'($value$plusargs("queued=%d", queued));
    if (queued == 0) queued = 1;
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("writer_pcm_segments", 0, 1'b1, c);

    // active cycles of the job without a limit
    write_reg(REG_JOB_LIMIT, 32'd0);
    for (int k = 0; k < 3; k++) begin
      int unsigned index;
      recovery_submit(c, 0, 0, 32'h1, index);
      recovery_wait(index, 400000);
      recovery_settle();
      if (!recovery_done.exists(index)) return;
      recovery_expect_clean(index, 0, "job without a limit");
      if (k == 0 || recovery_done[index].cycles < shortest) shortest = recovery_done[index].cycles;
      if (recovery_done[index].cycles > longest) longest = recovery_done[index].cycles;
    end
    $display("the job takes %0d to %0d cycles without a limit", shortest, longest);
    if (shortest <= margin) begin
      fail($sformatf("the job takes %0d cycles, too few for the sweep", shortest));
      return;
    end
    first_limit = shortest - margin;
    last_limit = longest + 2;

    // one job at a time; then, with +queued=N, N jobs committed at once for each limit, so that a job starts
    // while the one before it is in the back end
    for (int unsigned group = 1; group <= queued; group += queued - 1) begin
      for (int unsigned limit = first_limit; limit <= last_limit; limit += group) begin
        int unsigned index [$];
        write_reg(REG_JOB_LIMIT, limit);
        for (int unsigned k = 0; k < group; k++) begin
          int unsigned next;
          recovery_submit(c, 0, 0, 32'h1, next);
          index.push_back(next);
        end
        foreach (index[k]) recovery_wait(index[k], 400000);
        recovery_settle();
        foreach (index[k]) check_limit_job(index[k], limit, shortest, 0);
      end
      if (queued == 1) break;
    end
    write_reg(REG_JOB_LIMIT, 32'd0);
    recovery_no_drops();
    recovery_known_tags();
  endtask

  // three jobs of writer_pcm_segments committed at once under +first_limit=, which ends the second job in its
  // front end; once that job's record is read, JOB_LIMIT is set to the tail limit for the third job, which waits
  // behind it, so that the third job's kill falls at each step of its own decode. Each group takes a stream of its
  // own, because a kill in the second segment can leave the stream's next jobs without a picture (the listed
  // issue that limit_kill_next_job shows).
  task automatic test_queued_kill(); /*verilator no_inline_task*/
    localparam int unsigned GROUP = 3;
    int unsigned c;
    int unsigned shortest = 0;
    int unsigned first_limit = 0;
    int unsigned tail_from = 0;
    int unsigned tail_to = 0;
    int unsigned tail_step = 1;
    int unsigned ctus;
    int unsigned partial = 0;
    void'($value$plusargs("first_limit=%d", first_limit));
    void'($value$plusargs("tail_from=%d", tail_from));
    void'($value$plusargs("tail_to=%d", tail_to));
    void'($value$plusargs("tail_step=%d", tail_step));
    if (first_limit == 0 || tail_from == 0 || tail_to < tail_from || tail_step == 0) begin
      fail("+first_limit=, +tail_from=, +tail_to= and +tail_step= must name a range of limits");
      return;
    end
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("writer_pcm_segments", 0, 1'b1, c);
    ctus = ((u_jobs.clip_width[c] + RECOVERY_CTB - 1) / RECOVERY_CTB) *
           ((u_jobs.clip_height[c] + RECOVERY_CTB - 1) / RECOVERY_CTB);

    write_reg(REG_JOB_LIMIT, 32'd0);
    begin
      int unsigned index;
      recovery_submit(c, 0, 0, 32'h1, index);
      recovery_wait(index, 400000);
      recovery_settle();
      if (!recovery_done.exists(index)) return;
      recovery_expect_clean(index, 0, "job without a limit");
      shortest = recovery_done[index].cycles;
    end

    if ((tail_to - tail_from) / tail_step >= NUM_STREAMS) begin
      fail($sformatf("%0d tail limits for %0d streams", (tail_to - tail_from) / tail_step + 1, NUM_STREAMS));
      return;
    end
    for (int unsigned tail = tail_from; tail <= tail_to; tail += tail_step) begin
      int unsigned index [GROUP];
      int unsigned stream = (tail - tail_from) / tail_step;
      bit expired = 1'b0;
      longint unsigned start;
      write_reg(REG_JOB_LIMIT, first_limit);
      for (int unsigned k = 0; k < GROUP; k++) recovery_submit(c, 0, stream, 32'h1, index[k]);
      start = cycle;
      while (!expired && cycle - start < 100000) begin
        recovery_poll();
        foreach (u_jobs.error_log[i])
          if (u_jobs.error_log[i].tag == u_jobs.jobs[index[GROUP - 2]].tag) expired = 1'b1;
        if (!expired) wait_cycles(16);
      end
      if (!expired) begin
        fail($sformatf("JOB_LIMIT %0d: the second job of the group did not expire", first_limit));
        return;
      end
      write_reg(REG_JOB_LIMIT, tail);
      foreach (index[k]) recovery_wait(index[k], 400000);
      recovery_settle();
      for (int unsigned k = 0; k < GROUP; k++)
        check_limit_job(index[k], k == GROUP - 1 ? tail : first_limit, shortest, stream);
      if (recovery_done.exists(index[GROUP - 1]) && recovery_done[index[GROUP - 1]].status == DONE_ABORTED &&
          recovery_done[index[GROUP - 1]].concealed inside {[1 : ctus - 1]})
        partial++;
    end
    $display("%0d of the third jobs were killed with part of their picture decoded", partial);
    if (partial == 0) fail("no third job was killed with part of its picture decoded");
    write_reg(REG_JOB_LIMIT, 32'd0);
    recovery_no_drops();
    recovery_known_tags();
  endtask

  // JOB_LIMIT swept across whole jobs (headers, slice data, the second segment): a killed job has the job
  // limit's WATCHDOG record and no other, and each CTU of its picture is written once, decoded or concealed
  task automatic test_limit_kill(); /*verilator no_inline_task*/
    string list;
    string names [$];
    string name = "";
    int unsigned steps = 16;
    int unsigned fine_step = 8;
    int unsigned fine_from = 0;
    int unsigned fine_to = 0;
    int unsigned first_limits [$];
    string limit_list;
    if (!$value$plusargs("clips=%s", list)) begin
      fail("no +clips= list");
      return;
    end
    void'($value$plusargs("steps=%d", steps));
    void'($value$plusargs("fine_step=%d", fine_step));
    void'($value$plusargs("fine_from=%d", fine_from));
    void'($value$plusargs("fine_to=%d", fine_to));
    // limits run ahead of the sweep, given as a comma-separated list
    if ($value$plusargs("limits=%s", limit_list)) begin
      for (int i = 0; i <= limit_list.len(); i++) begin
        if (i == limit_list.len() || limit_list[i] == ",") begin
          if (name.len() > 0) first_limits.push_back(name.atoi());
          name = "";
        end else begin
          name = {name, string'(limit_list[i])};
        end
      end
    end
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (name.len() > 0) names.push_back(name);
        name = "";
      end else begin
        name = {name, string'(list[i])};
      end
    end
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    foreach (names[k]) begin
      int unsigned c;
      int unsigned index;
      int unsigned length;
      int unsigned limits [$];
      bit pcm = names[k].substr(0, 9) == "writer_pcm";
      u_jobs.load_clip(names[k], k % NUM_STREAMS, 1'b1, c);
      write_reg(REG_JOB_LIMIT, 32'd0);
      recovery_submit(c, 0, k % NUM_STREAMS, 32'h1, index);
      recovery_wait(index, 1000000);
      recovery_settle();
      if (!recovery_done.exists(index)) return;
      recovery_expect_clean(index, 0, {names[k], " without a limit"});
      length = recovery_done[index].cycles;
      $display("%s: %0d cycles without a limit", names[k], length);
      // coarse steps across the job, and fine ones over its first quarter, where the bitstream is fetched
      for (int unsigned step = 1; step < steps; step++) limits.push_back(length * step / steps);
      if (fine_step > 0)
        for (int unsigned limit = fine_from > 0 ? fine_from : fine_step; limit < (fine_to > 0 ? fine_to : length / 4);
             limit += fine_step)
          limits.push_back(limit);
      foreach (first_limits[l]) limits.push_front(first_limits[first_limits.size() - 1 - l]);
      foreach (limits[l]) begin
        comp_rec_t rec;
        err_rec_t records [$];
        bit written;
        bit once;
        int unsigned limit = limits[l];
        string what;
        longint unsigned bitstream_reads = u_mem.reads_by_id[0];
        longint unsigned descriptor_reads = u_mem.reads_by_id[1];
        write_reg(REG_JOB_LIMIT, limit);
        recovery_submit(c, 0, k % NUM_STREAMS, 32'h1, index);
        recovery_wait(index, 1000000);
        recovery_settle();
        if (!recovery_done.exists(index)) return;
        rec = recovery_done[index];
        what = $sformatf("%s JOB_LIMIT %0d tag %h", names[k], limit, rec.tag);
        recovery_records(index, records);
        recovery_written(index, written, once);
        $display("%s: status %0d damaged %0d, %0d records, COMP_W6 %0d errors %0d concealed, COMP_W7 %0d, %0d bitstream and %0d descriptor reads, %s",
                 what, rec.status, rec.damaged, records.size(), rec.errors, rec.concealed, rec.cycles,
                 u_mem.reads_by_id[0] - bitstream_reads, u_mem.reads_by_id[1] - descriptor_reads,
                 written ? "picture written" : "no sample written");
        foreach (records[r])
          if (records[r].err_class != ERR_WATCHDOG || records[r].source != SRC_JOB_LIMIT ||
              records[r].detail != LIMIT_DETAIL || records[r].stream != k % NUM_STREAMS)
            fail($sformatf("%s: record %s, a killed job has only the job limit's WATCHDOG (source 12, detail 2)", what,
                           record_text(records[r])));
        if ((rec.status == DONE_ABORTED || limit + EXPIRY_SEEN <= rec.cycles) && records.size() != 1)
          fail($sformatf("%s: %0d records for a job that ran %0d cycles, expected the WATCHDOG record alone", what,
                         records.size(), rec.cycles));
        if (rec.errors != records.size())
          fail($sformatf("%s: COMP_W6 counts %0d errors, %0d records name the job", what, rec.errors, records.size()));
        if (rec.status != DONE_ABORTED && rec.status != DONE_DECODED)
          fail($sformatf("%s: status %0d with %0d records, expected aborted or decoded for an access unit with an IDR picture",
                         what, rec.status, records.size()));
        if (rec.concealed != 0 && !rec.damaged) fail($sformatf("%s: concealed CTUs in a picture not damaged", what));
        if (!written && rec.concealed != 0)
          fail($sformatf("%s: %0d CTUs counted as concealed, but no sample was written", what, rec.concealed));
        if (written && pcm) begin
          int unsigned decoded;
          int unsigned grey;
          int unsigned other;
          recovery_ctus(index, 0, decoded, grey, other);
          if (other != 0 || grey != rec.concealed)
            fail($sformatf("%s: %0d CTUs decoded, %0d grey and %0d neither, against %0d concealed", what, decoded, grey,
                           other, rec.concealed));
        end
        if (written && !pcm && rec.concealed == 0) begin
          string first_bad;
          int unsigned bad = recovery_mismatches(index, 0, first_bad);
          if (bad != 0) fail($sformatf("%s: nothing concealed, but %0d samples differ from ffmpeg's, first at %s", what,
                                       bad, first_bad));
        end
      end
    end
    write_reg(REG_JOB_LIMIT, 32'd0);
    recovery_no_drops();
    recovery_known_tags();
  endtask

  // the I, P, P clip recovery/inter8_tmvp_32x16 (each P picture lists only the picture before it) with one
  // failing burst in picture 1 and then, with the clip started again, in picture 2: the picture of the failing
  // burst is damaged, the damage carries to the picture that references it, every other picture is ffmpeg's, and
  // the burst gives one record of the unit that the interface specification names
  task automatic test_bus_damage(); /*verilator no_inline_task*/
    localparam int unsigned UNITS = 3;
    string kind = "";
    int unsigned c;
    void'($value$plusargs("bus_case=%s", kind));
    if (kind != "ref_read" && kind != "mf_read" && kind != "sample_write" && kind != "ref_write") begin
      fail($sformatf("+bus_case=%s is none of ref_read, mf_read, sample_write, ref_write", kind));
      return;
    end
    u_jobs.setup_streams();
    write_reg(REG_CTRL, 32'h1);
    u_jobs.load_clip("inter8_tmvp_32x16", 0, 1'b1, c);
    if (u_jobs.au_first[c].size() != UNITS) begin
      fail($sformatf("the clip holds %0d access units, expected %0d", u_jobs.au_first[c].size(), UNITS));
      return;
    end
    for (int unsigned target = 1; target < UNITS; target++) begin
      int unsigned index [UNITS];
      int shot = -1;
      bit damaged [UNITS];
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        host_job_t job;
        recovery_submit(c, unit, 0, unit == 0 ? 32'h1 : 32'h0, index[unit]);
        job = u_jobs.jobs[index[unit]];
        // reads go to the reference's buffers, writes to the picture's own
        if (unit + 1 == target && kind == "ref_read")
          shot = u_mem.add_shot(job.ref_copy, job.ref_copy + job.ref_luma_size + job.ref_chroma_size, 1'b1, 8, 15, 1,
                                2'(RESP_SLVERR));
        if (unit + 1 == target && kind == "mf_read")
          shot = u_mem.add_shot(job.mf, job.mf + u_jobs.mf_bytes(job), 1'b1, 2, 2, 1, 2'(RESP_SLVERR));
        if (unit == target && kind == "sample_write")
          shot = u_mem.add_shot(job.luma, job.luma + longint'(job.pitch) * job.max_height, 1'b0, 0, 0, 1,
                                2'(RESP_SLVERR));
        if (unit == target && kind == "ref_write")
          shot = u_mem.add_shot(job.ref_copy + job.ref_luma_size, job.ref_copy + job.ref_luma_size + job.ref_chroma_size,
                                1'b0, 0, 0, 1, 2'(RESP_SLVERR));
      end
      for (int unsigned unit = 0; unit < UNITS; unit++) recovery_wait(index[unit], 400000);
      recovery_settle();
      if (shot < 0 || u_mem.shots[shot].hits != 1) begin
        fail($sformatf("%s in picture %0d: the memory answered %0d bursts with SLVERR, expected one", kind, target,
                       shot < 0 ? 0 : u_mem.shots[shot].hits));
        continue;
      end
      for (int unsigned unit = 0; unit < UNITS; unit++) begin
        comp_rec_t rec;
        err_rec_t records [$];
        bit written;
        bit once;
        string what = $sformatf("%s in picture %0d, picture %0d", kind, target, unit);
        damaged[unit] = unit == target || (unit > 0 && damaged[unit - 1]);
        if (!recovery_done.exists(index[unit])) continue;
        rec = recovery_done[index[unit]];
        recovery_records(index[unit], records);
        recovery_written(index[unit], written, once);
        if (rec.status != DONE_DECODED || rec.concealed != 0)
          fail($sformatf("%s (tag %h): status %0d with %0d concealed CTUs, expected decoded with none", what, rec.tag,
                         rec.status, rec.concealed));
        if (rec.damaged != damaged[unit])
          fail($sformatf("%s (tag %h): damaged %0d, expected %0d", what, rec.tag, rec.damaged, damaged[unit]));
        if (unit == target) begin
          int unsigned source = kind == "ref_read" ? SRC_INTER : SRC_AXI;
          if (records.size() != 1 || records[0].err_class != ERR_BUS || records[0].source != source ||
              records[0].stream != 0) begin
            fail($sformatf("%s (tag %h): %0d records, expected exactly one BUS record from source %0d", what, rec.tag,
                           records.size(), source));
            foreach (records[r]) $display("  record %s", record_text(records[r]));
          end
        end else if (records.size() != 0) begin
          fail($sformatf("%s (tag %h): %0d records, first %s, for a picture whose bursts all succeeded", what, rec.tag,
                         records.size(), record_text(records[0])));
        end
        if (!damaged[unit]) begin
          string first_bad;
          int unsigned bad = recovery_mismatches(index[unit], unit, first_bad);
          if (bad != 0) fail($sformatf("%s (tag %h): %0d samples differ from ffmpeg's, first at %s", what, rec.tag, bad,
                                       first_bad));
        end
      end
    end
    recovery_no_drops();
    recovery_known_tags();
  endtask

  // every valid and ready output of both buses, and o_irq, by name when high
  function automatic string outputs_high();
    string text = "";
    if (s_awready) text = {text, " o_s_axil_awready"};
    if (s_wready) text = {text, " o_s_axil_wready"};
    if (s_arready) text = {text, " o_s_axil_arready"};
    if (s_bvalid) text = {text, " o_s_axil_bvalid"};
    if (s_rvalid) text = {text, " o_s_axil_rvalid"};
    if (o_irq) text = {text, " o_irq"};
    if (m_awvalid) text = {text, " o_m_axi_awvalid"};
    if (m_wvalid) text = {text, " o_m_axi_wvalid"};
    if (m_bready) text = {text, " o_m_axi_bready"};
    if (m_arvalid) text = {text, " o_m_axi_arvalid"};
    if (m_rready) text = {text, " o_m_axi_rready"};
    return text;
  endfunction

  // a register read and a register write whose responses the host does not take
  task automatic hold_register_responses(); /*verilator no_inline_task*/
    int unsigned waited = 0;
    @(posedge i_clk);
    u_host.o_rready <= 1'b0;
    u_host.o_bready <= 1'b0;
    u_host.o_arvalid <= 1'b1;
    u_host.o_araddr <= REG_ID;
    u_host.o_awvalid <= 1'b1;
    u_host.o_awaddr <= REG_JOB_W0 + 16'd60;
    u_host.o_wvalid <= 1'b1;
    u_host.o_wdata <= 32'h0000_5a5a;
    u_host.o_wstrb <= '1;
    while (!(s_rvalid && s_bvalid) && waited < 100) begin
      @(posedge i_clk);
      if (u_host.o_arvalid && s_arready) u_host.o_arvalid <= 1'b0;
      if (u_host.o_awvalid && s_awready) u_host.o_awvalid <= 1'b0;
      if (u_host.o_wvalid && s_wready) u_host.o_wvalid <= 1'b0;
      waited++;
    end
    u_host.o_arvalid <= 1'b0;
    u_host.o_awvalid <= 1'b0;
    u_host.o_wvalid <= 1'b0;
  endtask

  // i_rst_n falls between two clock edges while a read and a write response are held, IRQ_STATUS bit 3 is set
  // and enabled, and memory traffic is in flight; every valid and ready output and o_irq must be low from then on,
  // sampled between the edges, for falls at several points of the cycle
  task automatic test_reset_async(); /*verilator no_inline_task*/
    int unsigned offsets [3] = '{1, 4, 8};
    int unsigned c;
    u_jobs.load_clip("intra8_64x64", 0, 1'b0, c);
    foreach (offsets[round]) begin
      int unsigned first = u_jobs.jobs.size();
      int unsigned index;
      longint unsigned start;
      string high;
      int unsigned samples = 0;
      u_jobs.setup_streams();
      write_reg(REG_IRQ_ENABLE, 32'd1 << IRQ_COMMIT_REFUSED);
      for (int i = 0; i <= JOB_QUEUE_DEPTH; i++) recovery_submit(c, 0, i % NUM_STREAMS, 32'h1, index);
      write_reg(REG_CTRL, 32'h1);
      start = cycle;
      while (u_mem.outstanding_reads() == 0 && cycle - start < 20000) wait_cycles(1);
      hold_register_responses();
      wait_cycles(2);
      high = outputs_high();
      $display("[%0d] round %0d: before reset, high:%s; %0d reads and %0d writes outstanding", cycle, round, high,
               u_mem.outstanding_reads(), u_mem.write_q.size());
      if (!s_rvalid || !s_bvalid || !o_irq || u_mem.outstanding_reads() == 0)
        fail($sformatf("round %0d: RVALID %0d, BVALID %0d, o_irq %0d and %0d reads outstanding before the reset, expected all",
                       round, s_rvalid, s_bvalid, o_irq, u_mem.outstanding_reads()));

      // reset falls between edges and is sampled between edges
      @(posedge i_clk);
      repeat (offsets[round]) #1;
      i_rst_n = 1'b0;
      #1;
      for (int edge_count = 0; edge_count < 4; edge_count++) begin
        high = outputs_high();
        samples++;
        if (high != "")
          fail($sformatf("round %0d: high while i_rst_n is low, %0d edges after it fell %0d time units past an edge:%s",
                         round, edge_count, offsets[round], high));
        @(posedge i_clk);
        #2;
      end
      $display("[%0d] round %0d: %0d samples during reset", cycle, round, samples);
      u_host.o_rready <= 1'b1;
      u_host.o_bready <= 1'b1;
      for (int j = first; j < u_jobs.jobs.size(); j++) u_mem.remove_windows(j);
      wait_cycles(4);
      i_rst_n <= 1'b1;
      @(posedge i_clk);
      expect_reg(REG_ID, ID_VALUE, '1, "ID after the reset");
      expect_reg(REG_STATUS, 32'd0, '1, "STATUS after the reset");
      expect_reg(REG_IRQ_STATUS, 32'd0, '1, "IRQ_STATUS after the reset");
      expect_reg(REG_IRQ_ENABLE, 32'd0, '1, "IRQ_ENABLE after the reset");
      if (o_irq) fail($sformatf("round %0d: o_irq high after the reset", round));
    end
  endtask
