// written memory of both write ports
byte memory[longint];
int p010;

mf_rec_t mf_queue[$];
// motion-field entries sent, by the address they must be written to
mf_entry_t mf_sent[longint];

task automatic idle_sao_ports();
  mf_valid = 1'b0;
  pic_req_ready = 1'b0;
  pic_data_ready = 1'b0;
  mfw_req_ready = 1'b0;
  mfw_data_ready = 1'b0;
  pic_rsp_valid = 1'b0;
  mfw_rsp_valid = 1'b0;
  pic_rsp = '0;
  mfw_rsp = '0;
endtask

// the host fields of a picture record: job, buffers and pitch
function automatic pic_param_t host_picture(input int job_id);
  pic_param_t pic;
  pic = '0;
  pic.job = job_t'(job_id);
  pic.luma_base = addr_t'(LUMA_BASE);
  pic.chroma_base = addr_t'(CHROMA_BASE);
  pic.mf_base = addr_t'(MF_BASE);
  pic.pitch = pitch_t'(PITCH);
  pic.ref_luma_base = addr_t'(REF_LUMA_BASE);
  pic.ref_chroma_base = addr_t'(REF_CHROMA_BASE);
  return pic;
endfunction

// the motion-field records of a CTU, an entry for each 16x16 block inside the picture; random entries are
// kept in mf_sent for the check of the written field
task automatic push_mf_ctu(input ctu_info_t info, input bit random_entries);
  mf_rec_t rec;
  int x0 = int'(info.ctb_x) * size;
  int y0 = int'(info.ctb_y) * size;
  rec = '0;
  rec.kind = K_CTU;
  rec.payload = MF_PAYLOAD_W'(info);
  mf_queue.push_back(rec);
  for (int entry = 0; entry < (size / 16) * (size / 16); entry++) begin
    mf_entry_t value;
    int x16 = x0 / 16 + entry % (size / 16);
    int y16 = y0 / 16 + entry / (size / 16);
    value = random_entries ? mf_entry_t'({$urandom, $urandom, $urandom}) : '0;
    if (x16 * 16 < width && y16 * 16 < height) begin
      if (random_entries) begin
        mf_sent[longint'(MF_BASE)+longint'(y16)*((width+63)/64)*64+longint'(x16)*16] = value;
      end
      rec = '0;
      rec.kind = K_DATA;
      rec.payload = MF_PAYLOAD_W'(value);
      mf_queue.push_back(rec);
    end
  end
  rec = '0;
  rec.kind = K_CTU_END;
  mf_queue.push_back(rec);
endtask

task automatic push_mf_pic_end();
  mf_rec_t rec;
  rec = '0;
  rec.kind = K_PIC_END;
  mf_queue.push_back(rec);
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

// bursts into the reference copy, by plane and offset in the plane, and bytes of the copy written twice
typedef struct {
  bit     chroma;
  longint offset;
  int     beats;
} copy_burst_t;
copy_burst_t copy_bursts[$];
int copy_repeated;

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
  if (beat_index == 0 && longint'(req.addr) >= REF_LUMA_BASE && longint'(req.addr) < REF_CHROMA_BASE + 40'h10_0000)
  begin
    copy_burst_t burst;
    burst.chroma = longint'(req.addr) >= REF_CHROMA_BASE;
    burst.offset = longint'(req.addr) - (burst.chroma ? REF_CHROMA_BASE : REF_LUMA_BASE);
    burst.beats = int'(req.len) + 1;
    copy_bursts.push_back(burst);
  end
  for (int k = 0; k < 32; k++) begin
    if (data.strb[k] && address >= REF_LUMA_BASE && address < REF_CHROMA_BASE + 40'h10_0000 &&
        memory.exists(address + k))
      copy_repeated++;
    if (data.strb[k]) memory[address+k] = data.data[8*k+:8];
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
    pic_req_ready  <= $urandom_range(99) >= stall_percent;
    pic_data_ready <= $urandom_range(99) >= stall_percent;
    mfw_req_ready  <= $urandom_range(99) >= stall_percent;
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

function automatic int read_sample(int c, int x, int y);
  longint base = c == 0 ? LUMA_BASE : CHROMA_BASE;
  longint address;
  int value;
  if (c == 0) address = base + longint'(y) * PITCH + (p010 ? 2 * x : x);
  else address = base + longint'(y) * PITCH + (p010 ? 4 * x + 2 * (c - 1) : 2 * x + (c - 1));
  if (p010) begin
    if (!memory.exists(address) || !memory.exists(address + 1)) return -1;
    value = (int'(memory[address + 1]) & 255) * 256 + (int'(memory[address]) & 255);
    // the bits below a P010 sample must be zero, and -2 matches no expected sample
    if ((value & ((1 << (16 - (c == 0 ? bd_luma : bd_chroma))) - 1)) != 0) return -2;
    return value >> (16 - (c == 0 ? bd_luma : bd_chroma));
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
    if ((value & ((1 << (16 - (c == 0 ? bd_luma : bd_chroma))) - 1)) != 0) return -2;
    return value >> (16 - (c == 0 ? bd_luma : bd_chroma));
  end
  if (!memory.exists(address)) return -1;
  return int'(memory[address]) & 255;
endfunction

// the written picture against expected_sample, then the reference copy; sample_note adds to each message
function automatic int compare_written(input int shown);
  int mismatches = 0;
  for (int c = 0; c < 3; c++) begin
    for (int y = 0; y < (c ? height / 2 : height); y++) begin
      for (int x = 0; x < (c ? width / 2 : width); x++) begin
        int seen = read_sample(c, x, y);
        int want = expected_sample(c, x, y);
        if (seen != want) begin
          if (mismatches < shown)
            $error(
                "plane %0d (%0d,%0d) = %0d, expected %0d%s",
                c,
                x,
                y,
                seen,
                want,
                sample_note(
                    c, x, y
                )
            );
          mismatches++;
        end
      end
    end
  end
  return mismatches + compare_copy();
endfunction

// the written motion field against the entries sent
function automatic int compare_mf();
  int mismatches = 0;
  foreach (mf_sent[address]) begin
    logic [127:0] value;
    for (int k = 0; k < 16; k++) begin
      value[8*k+:8] = memory.exists(address + k) ? memory[address+k] : 8'hxx;
    end
    if (value !== 128'(mf_sent[address])) begin
      if (mismatches < 40) $error("motion field at %h differs", address);
      mismatches++;
    end
  end
  return mismatches;
endfunction

// each copy burst writes the rows of one area that lie in one tile row
function automatic int check_copy_bursts();
  int faults = 0;
  int ctb_rows = (height + size - 1) / size;
  foreach (copy_bursts[i]) begin
    int tile_y = int'(copy_bursts[i].offset / (8 * PITCH));
    int tile_x = int'((copy_bursts[i].offset % (8 * PITCH)) / 256);
    int top = 8 * tile_y + int'(copy_bursts[i].offset % 256) / 32;
    int unsigned first;
    int unsigned last;
    tb_nv_pkg::copy_band(copy_bursts[i].chroma, top, size, copy_bursts[i].chroma ? height / 2 : height, ctb_rows,
                         first, last);
    if (top != first || top + copy_bursts[i].beats - 1 != last) begin
      if (faults < 40)
        $error("copy burst of the %s plane, tile (%0d,%0d), first place %0d, %0d beats: rows %0d to %0d, expected the band of rows %0d to %0d",
               copy_bursts[i].chroma ? "CbCr" : "luma", tile_x, tile_y, top % 8, copy_bursts[i].beats, top,
               top + copy_bursts[i].beats - 1, first, last);
      faults++;
    end
  end
  if (copy_bursts.size() == 0) begin
    $error("no burst into the reference copy");
    faults++;
  end
  if (copy_repeated != 0) begin
    $error("%0d bytes of the reference copy written more than once", copy_repeated);
    faults++;
  end
  $display("%0d bursts of the reference copy held to their bands", copy_bursts.size());
  return faults;
endfunction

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
          for (
              int x = 32 * tx / bytes_per_sample;
              x < (32 * tx + 32) / bytes_per_sample && x < width;
              x++
          ) begin
            int c = plane == 0 ? 0 : 1 + x % 2;
            int sx = plane == 0 ? x : x / 2;
            int seen = read_copy_sample(c, sx, y);
            int expected = expected_sample(c, sx, y);
            if (seen != expected) tile_errors++;
          end
        end
        if (tile_errors != 0) begin
          if (mismatches < 40)
            $error("copy plane %0d tile (%0d,%0d): %0d samples differ", plane, tx, ty, tile_errors);
          mismatches += tile_errors;
        end
      end
    end
  end
  mismatches += check_copy_bursts();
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
      if (mismatches < 40)
        $error("copy plane %0d: byte %0d of row %0d lies outside the picture", plane, b, y);
      mismatches++;
    end
  end
  return mismatches;
endfunction
