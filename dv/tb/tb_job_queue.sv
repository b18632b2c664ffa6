module tb_job_queue #(
  parameter int unsigned NUM_STREAMS = 16
) (
  input logic i_clk
);

  import tb_nv_pkg::*;

  localparam int unsigned MAX_CLIPS = 400;
  localparam int unsigned STREAM_CTX_STRIDE = 32'h0004_0000;
  localparam int unsigned DESC_BYTES = 32;

  // clips
  int unsigned     num_clips = 0;
  string           clip_name [MAX_CLIPS];
  byte unsigned    clip_bytes [MAX_CLIPS][];
  int unsigned     au_first [MAX_CLIPS][$];
  int unsigned     au_last [MAX_CLIPS][$];
  int unsigned     clip_stream [MAX_CLIPS];
  int unsigned     clip_width [MAX_CLIPS];
  int unsigned     clip_height [MAX_CLIPS];
  int unsigned     clip_depth [MAX_CLIPS];
  int unsigned     clip_coded_width [MAX_CLIPS];
  int unsigned     clip_coded_height [MAX_CLIPS];
  int unsigned     clip_frames [MAX_CLIPS];
  byte unsigned    clip_ref [MAX_CLIPS][];
  bit              clip_has_ref [MAX_CLIPS];
  byte unsigned    clip_model_out [MAX_CLIPS][];
  bit              clip_has_model_out [MAX_CLIPS];
  int              clip_out_fd [MAX_CLIPS];
  int unsigned     clip_next_unit [MAX_CLIPS];
  int unsigned     clip_done_units [MAX_CLIPS];
  int unsigned     clip_output [MAX_CLIPS];
  int unsigned     clip_bad_pictures [MAX_CLIPS];
  bit              clip_skip_rasl [MAX_CLIPS];
  bit              clip_model [MAX_CLIPS];
  model_pic_t      model_pics [MAX_CLIPS][$];
  model_err_t      model_errs [MAX_CLIPS][$];
  int unsigned     clip_decoded [MAX_CLIPS];
  dpb_entry_t      clip_dpb [MAX_CLIPS][$];

  // jobs in flight and finished
  host_job_t            jobs [$];
  int unsigned     pending [$];
  comp_rec_t       completions [$];
  err_rec_t        error_log [$];

  // allocation and options
  longint unsigned next_desc = DESC_REGION;
  longint unsigned next_bits = BITS_REGION;
  longint unsigned next_pic  = PIC_REGION;
  int unsigned     next_tag = 16'h0100;
  int unsigned     split_buffers = 1;
  bit              unaligned_buffers = 1'b0;
  bit              use_irq = 1'b0;
  bit              full_job_record = 1'b1;
  bit              same_tag = 1'b0;
  string           cases_dir = "../../dv/tests/cases";
  string           ref_dir = "ref";
  string           out_dir = "out";
  string           model_dir = "";
  bit              refs_from_model = 1'b0;
  string           damage = "";
  int              damage_unit = -1;
  string           damage_model = "";
  bit              keep_errors = 1'b0;
  int unsigned     damage_cut = 0;
  string           job_order = "";
  int              record_source = -1;
  bit              compare_all = 1'b0;

  int unsigned     errors = 0;
  longint unsigned total_pictures = 0;
  int unsigned     nv12_pictures = 0;
  int unsigned     p010_pictures = 0;
  int unsigned     cropped_pictures = 0;
  longint unsigned first_commit = 0;
  longint unsigned last_done = 0;
  longint unsigned startup_sum = 0;
  longint unsigned startup_count = 0;
  longint          previous_last_write = -1;

  // cycles from one completion to the next, against the picture's luma samples
  longint unsigned total_samples = 0;
  longint unsigned partial_pictures = 0;
  longint unsigned irap_cycles = 0;
  longint unsigned irap_samples = 0;
  longint unsigned irap_pictures = 0;
  longint unsigned clip_cycles [MAX_CLIPS];
  longint unsigned clip_samples [MAX_CLIPS];
  longint unsigned clip_pictures [MAX_CLIPS];

  initial begin
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("refs=%s", ref_dir));
    void'($value$plusargs("out=%s", out_dir));
    void'($value$plusargs("split=%d", split_buffers));
    if (split_buffers < 1) split_buffers = 1;
    if ($test$plusargs("unaligned")) unaligned_buffers = 1'b1;
    if ($test$plusargs("irq")) use_irq = 1'b1;
    // JOB_W0..W11 only, for the register map before the reference copy
    if ($test$plusargs("short_job_record")) full_job_record = 1'b0;
    // every job with tag 0, which the decoder only echoes; for a single clean clip only, as records match by tag
    if ($test$plusargs("same_tag")) same_tag = 1'b1;
    void'($value$plusargs("damage=%s", damage));
    void'($value$plusargs("model=%s", model_dir));
    if ($test$plusargs("refs_model")) refs_from_model = 1'b1;
    void'($value$plusargs("damage_unit=%d", damage_unit));
    // the model's decode of the same damage, made from the clip by the damage script
    void'($value$plusargs("damage_model=%s", damage_model));
    // one hex digit a job, the position of its clip in the clip list; the rest round robin
    void'($value$plusargs("order=%s", job_order));
    // every record that the model raises comes from this source unit, so they arrive in the model's order
    void'($value$plusargs("record_source=%d", record_source));
    // every output picture is compared, also one marked damaged, which is otherwise left out
    if ($test$plusargs("compare_all")) compare_all = 1'b1;
  end

  function automatic void fail(input string text);
    errors++;
    $error("job queue: %s", text);
  endfunction

  function automatic longint unsigned now();
    return tb_nv_vdec.cycle;
  endfunction

  // register access
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data); /*verilator no_inline_task*/
    logic [1:0] resp;
    tb_nv_vdec.u_host.write(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("write %h answered %0d", addr, resp));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data); /*verilator no_inline_task*/
    logic [1:0] resp;
    tb_nv_vdec.u_host.read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read %h answered %0d", addr, resp));
  endtask

  task automatic reg_read64(input logic [15:0] addr, output longint unsigned value); /*verilator no_inline_task*/
    logic [31:0] lo;
    logic [31:0] hi;
    reg_read(addr, lo);
    reg_read(addr + 16'd4, hi);
    value = {hi, lo};
  endtask

  // stream context areas
  task automatic setup_streams(); /*verilator no_inline_task*/
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      longint unsigned base = CTX_REGION + longint'(s) * STREAM_CTX_STRIDE;
      reg_write(REG_CTX_BASE + 16'(8 * s), base[31:0]);
      reg_write(REG_CTX_BASE + 16'(8 * s + 4), {24'd0, base[39:32]});
      tb_nv_vdec.u_mem.add_window(base, base + CTX_AREA_BYTES, -1 - int'(s), 16'h0004);
    end
  endtask

  // clip loading and access-unit split (ITU-T H.265 7.4.2.4.4)
  function automatic int read_file(input string path, output byte unsigned data []);
    int fd;
    int value;
    byte unsigned buffer [$];
    fd = $fopen(path, "rb");
    if (fd == 0) return -1;
    value = $fgetc(fd);
    while (value >= 0) begin
      buffer.push_back(value[7:0]);
      value = $fgetc(fd);
    end
    $fclose(fd);
    data = new[buffer.size()];
    foreach (buffer[i]) data[i] = buffer[i];
    return buffer.size();
  endfunction

  function automatic bit starts_unit(input int unsigned nal_type);
    return (nal_type >= 32 && nal_type <= 35) || nal_type == 39 || (nal_type >= 41 && nal_type <= 44) ||
           (nal_type >= 48 && nal_type <= 55);
  endfunction

  // whether the next VCL NAL unit from byte i on starts a picture (or there is none)
  function automatic bit picture_follows(input int unsigned c, input int unsigned i);
    int unsigned size = clip_bytes[c].size();
    while (i + 5 < size) begin
      if (clip_bytes[c][i] == 8'h00 && clip_bytes[c][i+1] == 8'h00 && clip_bytes[c][i+2] == 8'h01 &&
          (clip_bytes[c][i+3] >> 1) < 32)
        return clip_bytes[c][i+5][7];
      i++;
    end
    return 1'b1;
  endfunction

  // a parameter set or other unit that sits between two slice segments of one picture starts no access unit,
  // since only those after the picture's last VCL NAL unit do
  function automatic void split_units(input int unsigned c);
    int unsigned size = clip_bytes[c].size();
    int unsigned begin_at = 0;
    bit seen_vcl = 1'b0;
    int unsigned i = 0;
    au_first[c].delete();
    au_last[c].delete();
    while (i + 3 < size) begin
      if (clip_bytes[c][i] == 8'h00 && clip_bytes[c][i+1] == 8'h00 && clip_bytes[c][i+2] == 8'h01) begin
        int unsigned start = i;
        int unsigned header = i + 3;
        int unsigned nal_type = int'(clip_bytes[c][header] >> 1) & 32'h3f;
        bit vcl = nal_type < 32;
        bit first_slice = header + 2 < size ? clip_bytes[c][header + 2][7] : 1'b0;
        while (start > begin_at && clip_bytes[c][start - 1] == 8'h00) start--;
        if (seen_vcl && ((vcl && first_slice) ||
                         (!vcl && starts_unit(nal_type) && picture_follows(c, header)))) begin
          au_first[c].push_back(begin_at);
          au_last[c].push_back(start);
          begin_at = start;
          seen_vcl = 1'b0;
        end
        if (vcl) seen_vcl = 1'b1;
        i = header;
      end else begin
        i++;
      end
    end
    au_first[c].push_back(begin_at);
    au_last[c].push_back(size);
  endfunction

  // a host that knows its access units from the container gives them in NAME.jobs, one byte range a line
  function automatic void read_jobs(input int unsigned c, input string path);
    int fd;
    int unsigned first;
    int unsigned last;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    au_first[c].delete();
    au_last[c].delete();
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%d %d", first, last) != 2 || last < first || last > clip_bytes[c].size()) begin
        fail($sformatf("%s: line not understood: %s", path, line));
        continue;
      end
      au_first[c].push_back(first);
      au_last[c].push_back(last);
    end
    $fclose(fd);
  endfunction

  // jobs lost to a reset: their windows go and nothing more is expected of them
  function automatic void forget_pending();
    foreach (pending[i]) tb_nv_vdec.u_mem.remove_windows(int'(pending[i]));
    pending.delete();
  endfunction

  // byte offset of the first VCL NAL unit's start code in an access unit
  function automatic int unsigned first_vcl(input int unsigned c, input int unsigned unit);
    int unsigned i = au_first[c][unit];
    while (i + 3 < au_last[c][unit]) begin
      if (clip_bytes[c][i] == 8'h00 && clip_bytes[c][i+1] == 8'h00 && clip_bytes[c][i+2] == 8'h01 &&
          (clip_bytes[c][i+3] >> 1) < 32) begin
        int unsigned start = i;
        while (start > au_first[c][unit] && clip_bytes[c][start - 1] == 8'h00) start--;
        return start;
      end
      i++;
    end
    return au_last[c][unit];
  endfunction

  // loads a clip, its reference pictures and their geometry; returns the clip index
  task automatic load_clip(input string name, input int unsigned stream, input bit need_ref, output int unsigned c); /*verilator no_inline_task*/
    int fd;
    int count;
    string path;
    c = num_clips++;
    clip_name[c] = name;
    clip_stream[c] = stream;
    clip_next_unit[c] = 0;
    clip_done_units[c] = 0;
    clip_output[c] = 0;
    clip_bad_pictures[c] = 0;
    clip_skip_rasl[c] = 1'b0;
    clip_model[c] = 1'b0;
    clip_decoded[c] = 0;
    model_pics[c].delete();
    model_errs[c].delete();
    clip_dpb[c].delete();
    clip_has_ref[c] = 1'b0;
    clip_has_model_out[c] = 1'b0;
    clip_out_fd[c] = 0;
    path = {cases_dir, "/", name, ".hevc"};
    if (read_file(path, clip_bytes[c]) <= 0) begin
      fail($sformatf("cannot read %s", path));
      return;
    end
    split_units(c);
    read_jobs(c, {cases_dir, "/", name, ".jobs"});
    path = {ref_dir, "/", name, ".info"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s (made by the reference target); the clip is not run", path));
      au_first[c].delete();
      au_last[c].delete();
      return;
    end
    count = $fscanf(fd, "%d %d %d %d %d %d", clip_width[c], clip_height[c], clip_depth[c], clip_frames[c],
                    clip_coded_width[c], clip_coded_height[c]);
    $fclose(fd);
    if (count != 6) begin
      fail($sformatf("%s: %0d fields parsed, expected 6; the clip is not run", path, count));
      au_first[c].delete();
      au_last[c].delete();
      return;
    end
    if (need_ref) begin
      path = {ref_dir, "/", name, ".yuv"};
      if (read_file(path, clip_ref[c]) < 0) fail($sformatf("cannot read %s", path));
      else clip_has_ref[c] = 1'b1;
    end
    // the damaged clip's pictures that the model marks damaged are compared with the model's, the others with
    // the reference
    if (damage_model != "" && damage != "" && c == 0) begin
      load_model(c, damage_model);
      path = {damage_model, "/out.yuv"};
      if (read_file(path, clip_model_out[c]) < 0) fail($sformatf("cannot read %s", path));
      else clip_has_model_out[c] = 1'b1;
    end else if (model_dir != "") begin
      load_model(c, {model_dir, "/", name});
    end
    path = {out_dir, "/", name, ".yuv"};
    clip_out_fd[c] = $fopen(path, "wb");
    if (clip_out_fd[c] == 0) fail($sformatf("cannot write %s", path));
    $display("clip %s: %0d bytes, %0d access units, %0dx%0d, %0d bits, %0d pictures expected on stream %0d",
             name, clip_bytes[c].size(), au_first[c].size(), clip_width[c], clip_height[c], clip_depth[c],
             clip_frames[c], stream);
  endtask

  // the reference model's picture and error dumps of a clip
  task automatic load_model(input int unsigned c, input string dir); /*verilator no_inline_task*/
    string path;
    string line;
    int fd;
    path = {dir, "/pictures.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s (made by the model reference target)", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      model_pic_t pic;
      logic [31:0] field [9];
      int count = $sscanf(line, "pic %h %h %h %h %h %h %h %h %h", field[0], field[1], field[2], field[3], field[4],
                          field[5], field[6], field[7], field[8]);
      if (count == 5 || count == 8 || count == 9) begin
        pic.poc = int'(signed'(field[1]));
        pic.damaged = field[2][0];
        pic.concealed = int'(field[3]);
        pic.output_flag = field[4][0];
        pic.width = count >= 8 ? int'(field[5]) : 0;
        pic.height = count >= 8 ? int'(field[6]) : 0;
        pic.depth = count >= 8 ? int'(field[7]) : 0;
        pic.not_stored = count == 9 ? field[8][0] : 1'b0;
        model_pics[c].push_back(pic);
      end else if (line.len() > 1) begin
        fail($sformatf("%s: line not understood: %s", path, line));
      end
    end
    $fclose(fd);
    path = {dir, "/errors.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot read %s", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      model_err_t err;
      logic [31:0] field [7];
      if ($sscanf(line, "err %h %h %h %h %h %h %h", field[0], field[1], field[2], field[3], field[4], field[5],
                  field[6]) == 7) begin
        err.err_class = int'(field[0]);
        err.slice_addr = int'(field[2]);
        err.ctu_addr = int'(field[3]);
        err.nal_offset = int'(field[4]);
        err.bit_offset = int'(field[5]);
        err.poc = int'(signed'(field[6]));
        model_errs[c].push_back(err);
      end else if (line.len() > 1) begin
        fail($sformatf("%s: line not understood: %s", path, line));
      end
    end
    $fclose(fd);
    clip_model[c] = 1'b1;
    $display("clip %s: the model decodes %0d pictures with %0d errors", clip_name[c], model_pics[c].size(),
             model_errs[c].size());
  endtask

  // a decoded completion against the model's picture of the same decode index
  function automatic void check_model_picture(input int unsigned c, input int unsigned index, input comp_rec_t rec);
    int unsigned k = clip_decoded[c]++;
    model_pic_t pic;
    if (k >= model_pics[c].size()) begin
      fail($sformatf("%s tag %h: decoded picture %0d, the model decodes only %0d", clip_name[c], rec.tag, k,
                     model_pics[c].size()));
      return;
    end
    pic = model_pics[c][k];
    jobs[index].model_damaged = pic.damaged;
    if (rec.poc != pic.poc || rec.damaged != pic.damaged || rec.concealed != pic.concealed ||
        rec.output_flag != pic.output_flag || rec.not_stored != pic.not_stored)
      fail($sformatf("%s tag %h: POC %0d damaged %0d concealed %0d output %0d not stored %0d, the model has %0d %0d %0d %0d %0d",
                     clip_name[c], rec.tag, rec.poc, rec.damaged, rec.concealed, rec.output_flag, rec.not_stored,
                     pic.poc, pic.damaged, pic.concealed, pic.output_flag, pic.not_stored));
  endfunction

  // error records of a clip against the model's, with NAL offsets taken from the job to the stream
  function automatic void check_model_errors(input int unsigned c);
    bit used [$];
    int previous = -1;
    foreach (error_log[i]) used.push_back(1'b0);
    // records held in the FIFO are checked by the test that keeps them
    for (int m = 0; m < (keep_errors ? 0 : model_errs[c].size()); m++) begin
      bit found = 1'b0;
      foreach (error_log[i]) begin
        int job = job_of_tag(error_log[i].tag);
        if (!found && !used[i] && job >= 0 && jobs[job].clip == c && error_log[i].err_class == model_errs[c][m].err_class &&
            error_log[i].poc == model_errs[c][m].poc && error_log[i].slice_addr == model_errs[c][m].slice_addr &&
            error_log[i].ctu_addr == model_errs[c][m].ctu_addr &&
            stream_offset(c, job, error_log[i].nal_offset) == model_errs[c][m].nal_offset &&
            error_log[i].bit_offset == model_errs[c][m].bit_offset) begin
          found = 1'b1;
          used[i] = 1'b1;
          if (error_log[i].stream != jobs[job].stream)
            fail($sformatf("%s: record %s of tag %h carries stream %0d, the job's stream is %0d", clip_name[c],
                           class_name(error_log[i].err_class), error_log[i].tag, error_log[i].stream,
                           jobs[job].stream));
          if (record_source >= 0) begin
            if (error_log[i].source != record_source)
              fail($sformatf("%s: record %s at POC %0d bit %0d from source %0d, expected %0d", clip_name[c],
                             class_name(error_log[i].err_class), error_log[i].poc, error_log[i].bit_offset,
                             error_log[i].source, record_source));
            if (int'(i) < previous)
              fail($sformatf("%s: record %s at POC %0d bit %0d precedes a record that the model raises before it",
                             clip_name[c], class_name(error_log[i].err_class), error_log[i].poc,
                             error_log[i].bit_offset));
            previous = i;
          end
        end
      end
      if (!found)
        fail($sformatf("%s: no record for the model's %s at POC %0d slice %0d CTU %0d NAL %0d bit %0d", clip_name[c],
                       class_name(model_errs[c][m].err_class), model_errs[c][m].poc, model_errs[c][m].slice_addr,
                       model_errs[c][m].ctu_addr, model_errs[c][m].nal_offset, model_errs[c][m].bit_offset));
    end
    foreach (error_log[i]) begin
      int job = job_of_tag(error_log[i].tag);
      if (!used[i] && job >= 0 && jobs[job].clip == c)
        fail($sformatf("%s: record %s at POC %0d slice %0d CTU %0d NAL %0d bit %0d that the model does not raise",
                       clip_name[c], class_name(error_log[i].err_class), error_log[i].poc, error_log[i].slice_addr,
                       error_log[i].ctu_addr, stream_offset(c, job, error_log[i].nal_offset),
                       error_log[i].bit_offset));
    end
    if (clip_decoded[c] != model_pics[c].size())
      fail($sformatf("%s: %0d pictures decoded, the model decodes %0d", clip_name[c], clip_decoded[c],
                     model_pics[c].size()));
  endfunction

  // a NAL unit's offset in the clip as the model decodes it; a truncation moves the later access units back
  function automatic int unsigned stream_offset(input int unsigned c, input int job, input int unsigned nal_offset);
    int unsigned unit = jobs[job].unit;
    int unsigned offset = au_first[c][unit] + nal_offset;
    if (c == 0 && damage == "truncate" && damage_unit >= 0 && int'(unit) > damage_unit) offset -= damage_cut;
    return offset;
  endfunction

  function automatic int job_of_tag(input int unsigned tag);
    foreach (jobs[j]) if (jobs[j].tag == tag) return j;
    return -1;
  endfunction

  // bitstream buffers and descriptors of one job
  function automatic longint unsigned place_bitstream(input int unsigned c, input int unsigned first,
                                                      input int unsigned last);
    longint unsigned head = next_desc;
    int unsigned bytes = last - first;
    int unsigned pieces = split_buffers;
    int unsigned cut [$];
    int unsigned at = first;
    if (pieces > bytes) pieces = bytes > 0 ? bytes : 1;
    for (int unsigned k = 1; k < pieces; k++) cut.push_back(first + $urandom_range(bytes - 1, 1));
    cut.push_back(last);
    cut.sort();
    foreach (cut[k]) begin
      longint unsigned desc = next_desc;
      longint unsigned buffer = next_bits + (unaligned_buffers ? longint'($urandom_range(31, 1)) : 0);
      int unsigned length = cut[k] - at;
      bit is_last = k == cut.size() - 1;
      next_desc += DESC_BYTES;
      tb_nv_vdec.u_mem.load_bytes(buffer, clip_bytes[c], at, length);
      tb_nv_vdec.u_mem.poke64(desc, 64'(buffer));
      tb_nv_vdec.u_mem.poke32(desc + 8, length);
      tb_nv_vdec.u_mem.poke32(desc + 12, {31'd0, is_last});
      tb_nv_vdec.u_mem.poke64(desc + 16, is_last ? 64'd0 : 64'(next_desc));
      tb_nv_vdec.u_mem.poke64(desc + 24, 64'd0);
      next_bits = round_up(buffer + length + 64, 64);
      at = cut[k];
    end
    check_chain(c, head, first, last);
    return head;
  endfunction

  // walks the descriptor chain back out of memory, so a placement slip shows here and not as a decoder fault
  function automatic void check_chain(input int unsigned c, input longint unsigned head, input int unsigned first,
                                      input int unsigned last);
    longint unsigned desc = head;
    int unsigned at = first;
    bit done = 1'b0;
    for (int hops = 0; hops < 64 && !done; hops++) begin
      longint unsigned buffer = 0;
      longint unsigned next = 0;
      int unsigned length = tb_nv_vdec.u_mem.peek32(desc + 8);
      for (int i = 0; i < 5; i++) buffer |= longint'(tb_nv_vdec.u_mem.peek(desc + longint'(i))) << (8 * i);
      for (int i = 0; i < 5; i++) next |= longint'(tb_nv_vdec.u_mem.peek(desc + 16 + longint'(i))) << (8 * i);
      for (int unsigned i = 0; i < length; i++) begin
        if (at + i >= last || tb_nv_vdec.u_mem.peek(buffer + longint'(i)) != clip_bytes[c][at + i]) begin
          fail($sformatf("descriptor chain at %h does not hold the access unit's byte %0d", head, at + i));
          return;
        end
      end
      at += length;
      done = tb_nv_vdec.u_mem.peek(desc + 12) == 8'h01;
      desc = next;
    end
    if (!done || at != last) fail($sformatf("descriptor chain at %h holds %0d of %0d bytes", head, at - first,
                                            last - first));
  endfunction

  // picture buffers sized from the clip's coded size rounded up to whole 64x64 CTBs
  function automatic void place_buffers(inout host_job_t job, input int unsigned width, input int unsigned height,
                                        input int unsigned depth);
    int unsigned bytes_per_sample = depth > 8 ? 2 : 1;
    longint unsigned mf_pitch;
    job.max_width = int'(round_up(width, 64));
    job.max_height = int'(round_up(height, 64));
    job.pitch = int'(round_up(job.max_width * bytes_per_sample, 64));
    mf_pitch = 64 * ((job.max_width + 63) / 64);
    job.luma = next_pic;
    job.chroma = round_up(job.luma + longint'(job.pitch) * job.max_height + 4096, 4096);
    job.mf = round_up(job.chroma + longint'(job.pitch) * job.max_height / 2 + 4096, 4096);
    // tiled reference copy: rows of 8x32-byte tiles, luma plane then CbCr plane
    job.ref_luma_size = 8 * job.pitch * ((job.max_height + 7) / 8);
    job.ref_chroma_size = 8 * job.pitch * ((job.max_height + 15) / 16);
    job.ref_copy = round_up(job.mf + mf_pitch * (job.max_height / 16) + 4096, 4096);
    next_pic = round_up(job.ref_copy + job.ref_luma_size + job.ref_chroma_size + 4096, 65536);
  endfunction

  // 64 bytes per 64 columns for each row of 16x16 blocks
  function automatic longint unsigned mf_bytes(input host_job_t job);
    return longint'(64 * ((job.max_width + 63) / 64)) * ((job.max_height + 15) / 16);
  endfunction

  // job record into JOB_W0..W15, then JOB_COMMIT
  task automatic commit(inout host_job_t job); /*verilator no_inline_task*/
    logic [31:0] word [16];
    word[0] = {16'(job.tag), 8'(job.flags), 4'd0, 4'(job.stream)};
    word[1] = job.desc[31:0];
    word[2] = {24'd0, job.desc[39:32]};
    word[3] = job.luma[31:0];
    word[4] = {24'd0, job.luma[39:32]};
    word[5] = job.chroma[31:0];
    word[6] = {24'd0, job.chroma[39:32]};
    word[7] = job.mf[31:0];
    word[8] = {24'd0, job.mf[39:32]};
    word[9] = {16'd0, 16'(job.pitch)};
    word[10] = {16'(job.max_height), 16'(job.max_width)};
    word[11] = job.ref_copy[31:0];
    word[12] = {24'd0, job.ref_copy[39:32]};
    word[13] = job.ref_luma_size;
    word[14] = job.ref_chroma_size;
    word[15] = 32'd0;
    for (int i = 0; i < (full_job_record ? 16 : 12); i++) reg_write(REG_JOB_W0 + 16'(4 * i), word[i]);
    job.commit_cycle = now();
    reg_write(REG_JOB_COMMIT, 32'd1);
    if (first_commit == 0) first_commit = job.commit_cycle;
  endtask

  // builds, places and commits a job; returns its index
  task automatic submit(input int unsigned c, input int unsigned unit, input int unsigned first,
                        input int unsigned last, input int unsigned flags, input int unsigned expect_status,
                        input bit expect_clean, output int unsigned index); /*verilator no_inline_task*/
    host_job_t job;
    job.clip = c;
    job.unit = unit;
    job.tag = same_tag ? 0 : next_tag;
    next_tag = (next_tag + 1) & 32'hffff;
    job.stream = clip_stream[c];
    job.flags = flags;
    job.expect_status = expect_status;
    job.expect_clean = expect_clean;
    job.injected = 1'b0;
    job.done_cycle = 0;
    job.desc = place_bitstream(c, first, last);
    place_buffers(job, clip_coded_width[c], clip_coded_height[c], clip_depth[c]);
    index = jobs.size();
    tb_nv_vdec.u_mem.add_window(job.luma, job.luma + longint'(job.pitch) * job.max_height, int'(index), 16'h0001);
    tb_nv_vdec.u_mem.add_window(job.chroma, job.chroma + longint'(job.pitch) * job.max_height / 2, int'(index),
                                16'h0001);
    tb_nv_vdec.u_mem.add_window(job.mf, job.mf + mf_bytes(job), int'(index), 16'h0002);
    tb_nv_vdec.u_mem.add_copy_buffer(int'(index), job.ref_copy, job.ref_luma_size, job.ref_chroma_size, job.pitch);
    tb_nv_vdec.u_mem.add_output_buffer(job.luma, job.luma + longint'(job.pitch) * job.max_height);
    tb_nv_vdec.u_mem.add_output_buffer(job.chroma, job.chroma + longint'(job.pitch) * job.max_height / 2);
    commit(job);
    jobs.push_back(job);
    pending.push_back(index);
  endtask

  // a job with an explicit record, for the control tests
  task automatic submit_raw(input host_job_t job, output int unsigned index); /*verilator no_inline_task*/
    index = jobs.size();
    commit(job);
    jobs.push_back(job);
    pending.push_back(index);
  endtask

  // next access unit of a clip as one job; the first clip's unit damage_unit is truncated in its slice data or
  // has one bit flipped there
  task automatic submit_next(input int unsigned c); /*verilator no_inline_task*/
    int unsigned index;
    int unsigned unit = clip_next_unit[c]++;
    int unsigned last = au_last[c][unit];
    bit injected = c == 0 && int'(unit) == damage_unit && damage != "";
    if (injected) begin
      int unsigned vcl = first_vcl(c, unit);
      if (damage == "truncate") begin
        last = vcl + (last - vcl) / 2;
        damage_cut = au_last[c][unit] - last;
      end else begin
        int unsigned at = vcl + (last - vcl) * 3 / 4;
        clip_bytes[c][at] = clip_bytes[c][at] ^ 8'h10;
      end
      $display("clip %s: access unit %0d damaged by %s", clip_name[c], unit, damage);
    end
    submit(c, unit, au_first[c][unit], last, unit == 0 ? 32'h1 : 32'h0, expected_status(c, unit),
           !injected && !clip_model[c], index);
    jobs[index].injected = injected;
  endtask

  // RASL pictures of a CRA or BLA picture that starts a coded video sequence are skipped (H.265 8.1.3, C.5.2)
  function automatic int unsigned expected_status(input int unsigned c, input int unsigned unit);
    int unsigned vcl = first_vcl(c, unit);
    int unsigned at = vcl;
    int unsigned nal_type;
    while (clip_bytes[c][at] == 8'h00) at++;
    nal_type = int'(clip_bytes[c][at + 1] >> 1);
    if (nal_type >= 16 && nal_type <= 23) clip_skip_rasl[c] = (nal_type <= 18) || (nal_type == 21 && unit == 0);
    if ((nal_type == 8 || nal_type == 9) && clip_skip_rasl[c]) return DONE_SKIPPED;
    return DONE_DECODED;
  endfunction

  // the errors a completion counts are the records that carry its tag
  function automatic void check_error_counts();
    foreach (completions[i]) begin
      int unsigned seen = 0;
      foreach (error_log[k]) if (error_log[k].tag == completions[i].tag) seen++;
      if (seen != completions[i].errors)
        fail($sformatf("tag %h: completion counts %0d errors, %0d records carry its tag", completions[i].tag,
                       completions[i].errors, seen));
    end
    foreach (jobs[j]) begin
      if (jobs[j].injected) begin
        comp_rec_t rec;
        bit found = 1'b0;
        foreach (completions[i]) if (completions[i].tag == jobs[j].tag) begin
          rec = completions[i];
          found = 1'b1;
        end
        if (!found) fail($sformatf("tag %h: no completion for the damaged access unit", jobs[j].tag));
        else if (damage == "truncate" && (!rec.damaged || rec.errors == 0 || rec.concealed == 0))
          fail($sformatf("tag %h: truncated slice data gives damaged %0d, %0d errors, %0d concealed CTUs",
                         rec.tag, rec.damaged, rec.errors, rec.concealed));
      end
    end
    foreach (completions[i]) begin
      if ((completions[i].concealed != 0) && !completions[i].damaged)
        fail($sformatf("tag %h: %0d concealed CTUs in a picture not marked damaged", completions[i].tag,
                       completions[i].concealed));
    end
  endfunction

  // completion and error records
  task automatic read_completion(output comp_rec_t rec); /*verilator no_inline_task*/
    logic [31:0] word [8];
    for (int i = 0; i < 8; i++) reg_read(REG_COMP_W0 + 16'(4 * i), word[i]);
    rec = decode_comp(word);
    if (!word[0][0]) fail("COMP_W0 valid clear while STATUS counts a completion record");
    reg_write(REG_COMP_POP, 32'd1);
  endtask

  task automatic read_error(output err_rec_t rec); /*verilator no_inline_task*/
    logic [31:0] word [6];
    for (int i = 0; i < 6; i++) reg_read(REG_ERR_W0 + 16'(4 * i), word[i]);
    rec = decode_err(word);
    if (!word[0][0]) fail("ERR_W0 valid clear while STATUS counts an error record");
    reg_write(REG_ERR_POP, 32'd1);
  endtask

  // pops every record held; errors stay in the FIFO when keep_errors is set
  task automatic service(input bit keep_errors, output int unsigned got); /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] irq;
    int unsigned comps;
    int unsigned errs;
    got = 0;
    if (use_irq) begin
      int unsigned waited = 0;
      while (!tb_nv_vdec.o_irq && waited < 64) begin
        @(posedge i_clk);
        waited++;
      end
      reg_read(REG_IRQ_STATUS, irq);
      if (irq != 0) reg_write(REG_IRQ_STATUS, irq);
    end
    reg_read(REG_STATUS, status);
    comps = int'(status[12:8]);
    errs = int'(status[22:16]);
    if (!keep_errors) begin
      for (int unsigned i = 0; i < errs; i++) begin
        err_rec_t rec;
        read_error(rec);
        error_log.push_back(rec);
        $display("[%0d] error record: class %s stream %0d tag %h poc %0d slice %0d ctu %0d nal %0d bit %0d detail %0d source %0d",
                 now(), class_name(rec.err_class), rec.stream, rec.tag, rec.poc, rec.slice_addr, rec.ctu_addr,
                 rec.nal_offset, rec.bit_offset, rec.detail, rec.source);
      end
    end
    for (int unsigned i = 0; i < comps; i++) begin
      comp_rec_t rec;
      read_completion(rec);
      completions.push_back(rec);
      complete(rec);
      got++;
    end
  endtask

  task automatic complete(input comp_rec_t rec); /*verilator no_inline_task*/
    int unsigned index;
    longint unsigned interval;
    if (pending.size() == 0) begin
      fail($sformatf("completion for tag %h with no job in flight", rec.tag));
      return;
    end
    index = pending.pop_front();
    jobs[index].done_cycle = now();
    interval = jobs[index].done_cycle - (last_done != 0 ? last_done : first_commit);
    last_done = jobs[index].done_cycle;
    $display("[%0d] completion: tag %h stream %0d status %0d damaged %0d poc %0d slot %0d out %0d irap %0d nooutprior %0d notstored %0d reorder %0d dpbmax %0d release %h latency %0d conf %0d,%0d,%0d,%0d errors %0d concealed %0d cycles %0d",
             now(), rec.tag, rec.stream, rec.status, rec.damaged, rec.poc, rec.slot, rec.output_flag, rec.irap,
             rec.no_output_prior, rec.not_stored, rec.max_reorder, rec.max_dec_minus1, rec.release_mask, rec.max_latency,
             rec.conf_left, rec.conf_right, rec.conf_top, rec.conf_bottom, rec.errors, rec.concealed, rec.cycles);
    if (rec.tag != jobs[index].tag || rec.stream != jobs[index].stream)
      fail($sformatf("completion tag %h stream %0d, expected tag %h stream %0d (jobs complete in commit order)",
                     rec.tag, rec.stream, jobs[index].tag, jobs[index].stream));
    // a damaged clip can lose a picture, which the model's picture list then leaves out
    if (rec.status != jobs[index].expect_status &&
        !(jobs[index].clip < num_clips && clip_model[jobs[index].clip] && rec.status == DONE_NO_PICTURE))
      fail($sformatf("tag %h: status %0d, expected %0d", rec.tag, rec.status, jobs[index].expect_status));
    if (jobs[index].expect_clean && (rec.damaged || rec.errors != 0 || rec.concealed != 0))
      fail($sformatf("tag %h of a clean clip: damaged %0d, %0d errors, %0d concealed CTUs", rec.tag, rec.damaged,
                     rec.errors, rec.concealed));
    if (jobs[index].clip < num_clips) begin
      int unsigned c = jobs[index].clip;
      longint first_write;
      clip_done_units[c]++;
      if (rec.status == DONE_DECODED) begin
        longint this_first = tb_nv_vdec.u_mem.first_write(int'(index));
        int unsigned coded_w = clip_width[c] + rec.conf_left + rec.conf_right;
        int unsigned coded_h = clip_height[c] + rec.conf_top + rec.conf_bottom;
        int unsigned bps = clip_depth[c] > 8 ? 2 : 1;
        int unsigned missing [2];
        int unsigned repeated [2];
        int unsigned copy_faults;
        string copy_fault;
        bit other_size = 1'b0;
        // a damaged stream can switch to another picture size, which only the model's dump tells
        if (clip_model[c] && clip_decoded[c] < model_pics[c].size() && model_pics[c][clip_decoded[c]].width != 0 &&
            (model_pics[c][clip_decoded[c]].width != clip_coded_width[c] ||
             model_pics[c][clip_decoded[c]].height != clip_coded_height[c] ||
             (model_pics[c][clip_decoded[c]].depth > 8) != (clip_depth[c] > 8))) begin
          coded_w = model_pics[c][clip_decoded[c]].width;
          coded_h = model_pics[c][clip_decoded[c]].height;
          bps = model_pics[c][clip_decoded[c]].depth > 8 ? 2 : 1;
          other_size = 1'b1;
          $display("[%0d] tag %h: the model decodes this picture at %0dx%0d", now(), rec.tag, coded_w, coded_h);
        end
        if (!other_size && (coded_w != clip_coded_width[c] || coded_h != clip_coded_height[c]))
          fail($sformatf("tag %h: the conformance window %0d,%0d,%0d,%0d makes a %0dx%0d picture of %0dx%0d, not %0dx%0d",
                         rec.tag, rec.conf_left, rec.conf_right, rec.conf_top, rec.conf_bottom, clip_width[c],
                         clip_height[c], coded_w, coded_h, clip_coded_width[c], clip_coded_height[c]));
        total_samples += longint'(coded_w) * coded_h;
        if (coded_w % 64 != 0 || coded_h % 64 != 0) partial_pictures++;
        clip_cycles[c] += interval;
        clip_samples[c] += longint'(coded_w) * coded_h;
        clip_pictures[c]++;
        if (rec.irap) begin
          irap_cycles += interval;
          irap_samples += longint'(coded_w) * coded_h;
          irap_pictures++;
        end
        // every sample of the coded picture is written, each CTU exactly once
        tb_nv_vdec.u_mem.take_hits(jobs[index].luma, coded_w * bps, coded_h, jobs[index].pitch, missing[0],
                                   repeated[0]);
        tb_nv_vdec.u_mem.take_hits(jobs[index].chroma, ((coded_w + 1) / 2) * 2 * bps, (coded_h + 1) / 2,
                                   jobs[index].pitch, missing[1], repeated[1]);
        if (missing[0] != 0 || missing[1] != 0)
          fail($sformatf("tag %h: %0d luma and %0d chroma bytes of the %0dx%0d picture never written", rec.tag,
                         missing[0], missing[1], coded_w, coded_h));
        if (repeated[0] != 0 || repeated[1] != 0)
          fail($sformatf("tag %h: %0d luma and %0d chroma bytes written more than once", rec.tag, repeated[0],
                         repeated[1]));
        copy_faults = tb_nv_vdec.u_mem.take_copy(int'(index), coded_w * bps, coded_h, copy_fault);
        if (copy_faults != 0)
          fail($sformatf("tag %h: %0d faults in the bursts of the reference copy, the first: %s", rec.tag, copy_faults,
                         copy_fault));
        total_pictures++;
        // gap at the back end's output between the previous picture's last sample write and this one's first
        first_write = this_first;
        if (previous_last_write >= 0 && first_write >= 0) begin
          startup_sum += first_write > previous_last_write ? longint'(first_write - previous_last_write) : 0;
          startup_count++;
        end
        previous_last_write = tb_nv_vdec.u_mem.last_write(int'(index));
        if (clip_model[c]) check_model_picture(c, index, rec);
        picture_done(c, index, rec);
      end
    end
    tb_nv_vdec.u_mem.remove_windows(int'(index));
  endtask

  // host output order (ITU-T H.265 C.5.2) from the completion records
  function automatic int bump_candidate(input int unsigned c);
    int best = -1;
    for (int i = 0; i < clip_dpb[c].size(); i++) begin
      if (clip_dpb[c][i].needed && (best < 0 || clip_dpb[c][i].poc < clip_dpb[c][best].poc)) best = i;
    end
    return best;
  endfunction

  function automatic int unsigned needed_count(input int unsigned c);
    int unsigned count = 0;
    for (int i = 0; i < clip_dpb[c].size(); i++) if (clip_dpb[c][i].needed) count++;
    return count;
  endfunction

  // COMP_W3 holds SpsMaxLatencyPictures + 1, and 0 when there is no limit
  function automatic bit latency_hit(input int unsigned c, input comp_rec_t rec);
    if (rec.max_latency == 0) return 1'b0;
    for (int i = 0; i < clip_dpb[c].size(); i++)
      if (clip_dpb[c][i].needed && clip_dpb[c][i].latency >= rec.max_latency - 1) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void drop_unused(input int unsigned c);
    for (int i = clip_dpb[c].size() - 1; i >= 0; i--) begin
      if (!clip_dpb[c][i].needed && !clip_dpb[c][i].referenced) clip_dpb[c].delete(i);
    end
  endfunction

  task automatic bump(input int unsigned c); /*verilator no_inline_task*/
    int i = bump_candidate(c);
    if (i < 0) return;
    write_picture(c, clip_dpb[c][i].job, clip_dpb[c][i].poc);
    clip_dpb[c][i].needed = 1'b0;
    drop_unused(c);
  endtask

  task automatic picture_done(input int unsigned c, input int unsigned index, input comp_rec_t rec); /*verilator no_inline_task*/
    dpb_entry_t entry;
    for (int i = 0; i < clip_dpb[c].size(); i++) begin
      if (rec.release_mask[clip_dpb[c][i].slot]) clip_dpb[c][i].referenced = 1'b0;
    end
    // a picture that is not stored names no slot and releases none, and no held slot may be named
    if (rec.not_stored && (rec.slot != 0 || rec.release_mask != 0))
      fail($sformatf("tag %h is not stored but names DPB slot %0d and release mask %h", rec.tag, rec.slot,
                     rec.release_mask));
    for (int i = 0; i < clip_dpb[c].size(); i++) begin
      if (!rec.not_stored && clip_dpb[c][i].referenced && clip_dpb[c][i].slot == rec.slot)
        fail($sformatf("tag %h takes DPB slot %0d, which still holds the reference picture of POC %0d",
                       rec.tag, rec.slot, clip_dpb[c][i].poc));
    end
    if (rec.irap && clip_done_units[c] > 1) begin
      if (rec.no_output_prior) begin
        for (int i = 0; i < clip_dpb[c].size(); i++) clip_dpb[c][i].needed = 1'b0;
      end else begin
        while (bump_candidate(c) >= 0) bump(c);
      end
      for (int i = 0; i < clip_dpb[c].size(); i++) if (rec.release_mask[clip_dpb[c][i].slot]) clip_dpb[c][i].referenced = 1'b0;
    end
    drop_unused(c);
    while (needed_count(c) > rec.max_reorder || latency_hit(c, rec) ||
           (clip_dpb[c].size() >= rec.max_dec_minus1 + 1 && bump_candidate(c) >= 0))
      bump(c);
    // C.5.2.3: only a picture that is output counts, and only for pictures that follow it in output order
    if (rec.output_flag)
      for (int i = 0; i < clip_dpb[c].size(); i++)
        if (clip_dpb[c][i].needed && clip_dpb[c][i].poc > rec.poc) clip_dpb[c][i].latency++;
    entry.slot = rec.slot;
    entry.poc = rec.poc;
    entry.referenced = !rec.not_stored;
    entry.needed = rec.output_flag;
    entry.latency = 0;
    entry.job = index;
    clip_dpb[c].push_back(entry);
    while (needed_count(c) > rec.max_reorder || latency_hit(c, rec)) bump(c);
  endtask

  task automatic flush_clip(input int unsigned c); /*verilator no_inline_task*/
    while (bump_candidate(c) >= 0) bump(c);
    clip_dpb[c].delete();
    if (clip_out_fd[c] != 0) begin
      $fclose(clip_out_fd[c]);
      clip_out_fd[c] = 0;
    end
  endtask

  // one output picture: crop, write to the clip's YUV file and compare with the reference
  task automatic write_picture(input int unsigned c, input int unsigned index, input int poc); /*verilator no_inline_task*/
    host_job_t job = jobs[index];
    comp_rec_t rec;
    int unsigned bps = clip_depth[c] > 8 ? 2 : 1;
    int unsigned width = clip_width[c];
    int unsigned height = clip_height[c];
    int unsigned cw = (width + 1) / 2;
    int unsigned ch = (height + 1) / 2;
    longint unsigned frame_bytes = longint'(width * height + 2 * cw * ch) * bps;
    longint unsigned base = longint'(clip_output[c]) * frame_bytes;
    longint unsigned offset = 0;
    int unsigned left;
    int unsigned top;
    int unsigned mismatches = 0;
    int unsigned low_bits = 0;
    string first_bad = "";
    bit compare = clip_has_ref[c];
    bit from_model = 1'b0;
    foreach (completions[i]) if (completions[i].tag == job.tag && completions[i].stream == job.stream) rec = completions[i];
    left = rec.conf_left;
    top = rec.conf_top;
    // a picture marked damaged is concealed output and has no ffmpeg counterpart; every other picture must match
    if (clip_has_model_out[c]) from_model = job.model_damaged;
    else if (rec.damaged && !job.expect_clean && !refs_from_model) compare = 1'b0;
    if (compare_all && !compare)
      fail($sformatf("%s output picture %0d (POC %0d, tag %h) is not compared with the reference", clip_name[c],
                     clip_output[c], poc, job.tag));
    if (clip_has_ref[c] && base + frame_bytes > clip_ref[c].size())
      fail($sformatf("%s: output picture %0d (POC %0d) beyond the %0d reference pictures", clip_name[c],
                     clip_output[c], poc, clip_frames[c]));
    if (from_model && base + frame_bytes > clip_model_out[c].size())
      fail($sformatf("%s: output picture %0d (POC %0d) beyond the model's %0d bytes of pictures", clip_name[c],
                     clip_output[c], poc, clip_model_out[c].size()));
    for (int plane = 0; plane < 3; plane++) begin
      int unsigned pw = plane == 0 ? width : cw;
      int unsigned ph = plane == 0 ? height : ch;
      for (int unsigned y = 0; y < ph; y++) begin
        for (int unsigned x = 0; x < pw; x++) begin
          longint unsigned addr;
          int unsigned value;
          if (plane == 0) addr = job.luma + longint'(top + y) * job.pitch + longint'(left + x) * bps;
          else addr = job.chroma + longint'(top / 2 + y) * job.pitch + longint'((left / 2 + x) * 2 + plane - 1) * bps;
          if (bps == 1) begin
            value = tb_nv_vdec.u_mem.peek(addr);
          end else begin
            int unsigned word = {tb_nv_vdec.u_mem.peek(addr + 1), tb_nv_vdec.u_mem.peek(addr)};
            if (word[5:0] != 0) low_bits++;
            value = word >> 6;
          end
          for (int unsigned b = 0; b < bps; b++) begin
            logic [7:0] out = 8'(value >> (8 * b));
            if (clip_out_fd[c] != 0) $fwrite(clip_out_fd[c], "%c", out);
            if (compare && from_model && base + offset < clip_model_out[c].size() &&
                clip_model_out[c][base + offset] != out) begin
              if (mismatches == 0)
                first_bad = $sformatf("plane %0d x %0d y %0d byte %0d: the model has %h, seen %h", plane, x, y, b,
                                      clip_model_out[c][base + offset], out);
              mismatches++;
            end else if (compare && !from_model && base + offset < clip_ref[c].size() &&
                         clip_ref[c][base + offset] != out) begin
              if (mismatches == 0)
                first_bad = $sformatf("plane %0d x %0d y %0d byte %0d: expected %h, seen %h", plane, x, y, b,
                                      clip_ref[c][base + offset], out);
              mismatches++;
            end
            offset++;
          end
        end
      end
    end
    if (mismatches != 0) begin
      clip_bad_pictures[c]++;
      fail($sformatf("%s output picture %0d (POC %0d, tag %h): %0d bytes differ from the reference, first at %s",
                     clip_name[c], clip_output[c], poc, job.tag, mismatches, first_bad));
    end
    if (low_bits != 0)
      fail($sformatf("%s POC %0d: %0d P010 samples with low bits set", clip_name[c], poc, low_bits));
    $display("[%0d] output %s picture %0d POC %0d tag %h: %s", now(), clip_name[c], clip_output[c], poc, job.tag,
             !compare ? "not compared" : mismatches == 0 ? (from_model ? "matches the model" : "matches")
             : (from_model ? "differs from the model" : "differs"));
    clip_output[c]++;
    if (bps == 1) nv12_pictures++;
    else p010_pictures++;
    if (rec.conf_left != 0 || rec.conf_right != 0 || rec.conf_top != 0 || rec.conf_bottom != 0) cropped_pictures++;
  endtask

  // a clip that shares its stream with an earlier clip of the list starts once that clip's last unit is committed,
  // so its NEW_SEQUENCE job lands in the middle of the other streams' runs
  function automatic bit ready_to_submit(input int unsigned clips [$], input int unsigned k);
    int unsigned c = clips[k];
    if (clip_next_unit[c] >= au_first[c].size()) return 1'b0;
    for (int unsigned i = 0; i < k; i++)
      if (clip_stream[clips[i]] == clip_stream[c] && clip_next_unit[clips[i]] < au_first[clips[i]].size())
        return 1'b0;
    return 1'b1;
  endfunction

  // commits every access unit of the clips (round robin when interleaved) and collects all records
  task automatic run_clips(input int unsigned clips [$], input bit interleave, input longint unsigned budget); /*verilator no_inline_task*/
    int unsigned remaining = 0;
    int unsigned turn = 0;
    longint unsigned start = now();
    logic [31:0] status;
    foreach (clips[i]) remaining += au_first[clips[i]].size();
    while (remaining > 0 || pending.size() > 0) begin
      int unsigned got;
      // commit while the queue has room
      while (remaining > 0 && pending.size() < JOB_QUEUE_DEPTH) begin
        int unsigned c;
        int unsigned pick = turn;
        if (!interleave) begin
          pick = 0;
          while (clip_next_unit[clips[pick]] >= au_first[clips[pick]].size()) pick++;
        end else if (job_order.len() > 0) begin
          pick = job_order.substr(0, 0).atohex();
          job_order = job_order.substr(1, job_order.len() - 1);
          if (pick >= clips.size() || !ready_to_submit(clips, pick)) begin
            fail($sformatf("+order names clip %0d, which has no access unit to commit", pick));
            return;
          end
        end else begin
          while (!ready_to_submit(clips, pick % clips.size())) pick++;
          pick = pick % clips.size();
          turn = pick + 1;
        end
        c = clips[pick];
        submit_next(c);
        remaining--;
      end
      service(keep_errors, got);
      if (got == 0) repeat (32) @(posedge i_clk);
      if (now() - start > budget) begin
        fail($sformatf("%0d jobs still in flight after %0d cycles", pending.size(), budget));
        return;
      end
    end
    // records that trail the last completion
    begin
      int unsigned got;
      repeat (200) @(posedge i_clk);
      service(keep_errors, got);
      if (got != 0) fail($sformatf("%0d completions after the last job completed", got));
    end
    foreach (clips[i]) begin
      int unsigned c = clips[i];
      if (clip_model[c]) check_model_errors(c);
      flush_clip(c);
      if (clip_has_ref[c] && clip_output[c] != clip_frames[c])
        fail($sformatf("%s: %0d pictures output, the reference has %0d", clip_name[c], clip_output[c],
                       clip_frames[c]));
      $display("clip %s: %0d access units, %0d pictures output, %0d differ from the reference", clip_name[c],
               au_first[c].size(), clip_output[c], clip_bad_pictures[c]);
    end
    reg_read(REG_STATUS, status);
    if (status[4:0] != 0) fail($sformatf("STATUS %h: jobs still counted after every completion", status));
  endtask

endmodule
