module tb_axi_mem #(
  parameter int unsigned ID_W   = 4,
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned DATA_W = 256
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  // write address
  input  logic              i_awvalid,
  output logic              o_awready,
  input  logic [ID_W-1:0]   i_awid,
  input  logic [ADDR_W-1:0] i_awaddr,
  input  logic [7:0]        i_awlen,
  input  logic [2:0]        i_awsize,
  input  logic [1:0]        i_awburst,
  input  logic [3:0]        i_awcache,
  input  logic [2:0]        i_awprot,
  // write data
  input  logic              i_wvalid,
  output logic              o_wready,
  input  logic [DATA_W-1:0] i_wdata,
  input  logic [DATA_W/8-1:0] i_wstrb,
  input  logic              i_wlast,
  // write response
  output logic              o_bvalid,
  input  logic              i_bready,
  output logic [ID_W-1:0]   o_bid,
  output logic [1:0]        o_bresp,
  // read address
  input  logic              i_arvalid,
  output logic              o_arready,
  input  logic [ID_W-1:0]   i_arid,
  input  logic [ADDR_W-1:0] i_araddr,
  input  logic [7:0]        i_arlen,
  input  logic [2:0]        i_arsize,
  input  logic [1:0]        i_arburst,
  input  logic [3:0]        i_arcache,
  input  logic [2:0]        i_arprot,
  // read data
  output logic              o_rvalid,
  input  logic              i_rready,
  output logic [ID_W-1:0]   o_rid,
  output logic [DATA_W-1:0] o_rdata,
  output logic [1:0]        o_rresp,
  output logic              o_rlast
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned NUM_IDS    = 1 << ID_W;
  localparam int unsigned MAX_BEATS  = 16;
  localparam int unsigned TOTAL_READS = 64;
  // cycles the master may leave WVALID low while an accepted address still owes data
  localparam int unsigned W_GAP_LIMIT = 4;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned due;
    logic [1:0]      resp;
    bit              hold;
  } read_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    logic [1:0]      resp;
    int unsigned     gap;
    int              copy;
  } write_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    logic                last;
  } wbeat_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
  } bresp_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
    bit              on_read;
    bit              on_write;
    bit              hold;
  } fault_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int              key;
    logic [NUM_IDS-1:0] id_mask;
    longint          first_write;
    longint          last_write;
  } window_t;

  typedef struct {
    int              key;
    longint unsigned base;
    longint unsigned luma_bytes;
    longint unsigned chroma_bytes;
    int unsigned     pitch;
  } copy_buffer_t;

  // a burst into a tiled reference copy, with its strobes, until its picture is checked
  typedef struct {
    int                  key;
    bit                  chroma;
    longint unsigned     offset;
    int unsigned         beats;
    logic [DATA_W/8-1:0] strobes [MAX_BEATS];
  } copy_burst_t;

  // sparse memory of whole beats
  logic [DATA_W-1:0] lines [longint unsigned];

  read_t   read_q [NUM_IDS][$];
  write_t  write_q [$];
  wbeat_t  wbeat_q [$];
  bresp_t  bresp_q [NUM_IDS][$];
  fault_t  faults [$];
  window_t windows [$];
  copy_buffer_t copy_buffers [$];
  copy_burst_t  copy_bursts [int unsigned];
  int unsigned  copy_count = 0;

  // knobs
  int unsigned backpressure = 20;
  int unsigned latency_min  = 50;
  int unsigned latency_max  = 400;
  int unsigned bresp_min    = 10;
  int unsigned bresp_max    = 60;
  bit          interleave   = 1'b0;
  bit          check_windows = 1'b1;
  bit          check_ref_reads = 1'b0;
  longint unsigned output_lo [$];
  longint unsigned output_hi [$];

  // results
  longint unsigned now;
  int unsigned     errors;
  int unsigned     bus_faults_given;
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned reads_by_id [NUM_IDS];

  // sample writes per byte, for the written-once check of each picture
  bit              track_writes = 1'b1;
  int unsigned     write_hits [longint unsigned];

  // reference-copy bursts held to their bands
  int unsigned     copy_pictures_checked = 0;
  longint unsigned copy_bursts_checked = 0;

  // cover counters
  int unsigned cover_id_at_limit;
  int unsigned cover_long_bursts;
  int unsigned cover_4k_end;
  int unsigned cover_partial_beats;
  int unsigned cover_interleaved;
  int unsigned cover_reset_in_flight;

  int              read_cur;
  bit              in_reset = 1'b0;
  bit              gap_flagged;
  logic [NUM_IDS-1:0] bfm_read_ids = '0;

  // previous-cycle state for the stability checks
  logic              ar_stall;
  logic              aw_stall;
  logic              w_stall;
  logic [ID_W-1:0]   ar_id_q;
  logic [ADDR_W-1:0] ar_addr_q;
  logic [7:0]        ar_len_q;
  logic [ID_W-1:0]   aw_id_q;
  logic [ADDR_W-1:0] aw_addr_q;
  logic [7:0]        aw_len_q;
  logic [DATA_W-1:0] w_data_q;
  logic [DATA_W/8-1:0] w_strb_q;
  logic              w_last_q;

  initial begin
    now = 0;
    errors = 0;
    bus_faults_given = 0;
    read_beats = 0;
    write_beats = 0;
    read_cur = -1;
    gap_flagged = 1'b0;
    for (int i = 0; i < NUM_IDS; i++) reads_by_id[i] = 0;
    cover_id_at_limit = 0;
    cover_long_bursts = 0;
    cover_4k_end = 0;
    cover_partial_beats = 0;
    cover_interleaved = 0;
    cover_reset_in_flight = 0;
    if ($test$plusargs("mem_interleave")) interleave = 1'b1;
    if ($test$plusargs("check_ref_reads")) check_ref_reads = 1'b1;
    void'($value$plusargs("mem_backpressure=%d", backpressure));
    void'($value$plusargs("mem_latency_min=%d", latency_min));
    void'($value$plusargs("mem_latency_max=%d", latency_max));
    void'($value$plusargs("mem_bresp_min=%d", bresp_min));
    void'($value$plusargs("mem_bresp_max=%d", bresp_max));
  end

  // memory access for the testbench
  function automatic logic [7:0] peek(input longint unsigned addr);
    longint unsigned line = addr >> BEAT_SHIFT;
    int unsigned lane = int'(addr[BEAT_SHIFT-1:0]);
    if (!lines.exists(line)) return 8'h00;
    return lines[line][8*lane +: 8];
  endfunction

  function automatic void poke(input longint unsigned addr, input logic [7:0] value);
    longint unsigned line = addr >> BEAT_SHIFT;
    int unsigned lane = int'(addr[BEAT_SHIFT-1:0]);
    if (!lines.exists(line)) lines[line] = '0;
    lines[line][8*lane +: 8] = value;
  endfunction

  function automatic void poke32(input longint unsigned addr, input logic [31:0] value);
    for (int i = 0; i < 4; i++) poke(addr + longint'(i), value[8*i +: 8]);
  endfunction

  function automatic void poke64(input longint unsigned addr, input logic [63:0] value);
    for (int i = 0; i < 8; i++) poke(addr + longint'(i), value[8*i +: 8]);
  endfunction

  function automatic logic [31:0] peek32(input longint unsigned addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i +: 8] = peek(addr + longint'(i));
    return value;
  endfunction

  function automatic void load_bytes(input longint unsigned addr, input byte unsigned data [],
                                     input int unsigned first, input int unsigned count);
    for (int unsigned i = 0; i < count; i++) poke(addr + longint'(i), data[first + i]);
  endfunction

  function automatic int load_file(input string path, input longint unsigned addr);
    int fd;
    int value;
    int count = 0;
    fd = $fopen(path, "rb");
    if (fd == 0) return -1;
    value = $fgetc(fd);
    while (value >= 0) begin
      poke(addr + longint'(count), value[7:0]);
      count++;
      value = $fgetc(fd);
    end
    $fclose(fd);
    return count;
  endfunction

  // fault injection and write windows
  function automatic void add_fault(input longint unsigned lo, input longint unsigned hi, input logic [1:0] resp,
                                    input bit on_read, input bit on_write, input bit hold);
    fault_t fault;
    fault.lo = lo;
    fault.hi = hi;
    fault.resp = resp;
    fault.on_read = on_read;
    fault.on_write = on_write;
    fault.hold = hold;
    faults.push_back(fault);
  endfunction

  function automatic void clear_faults();
    faults.delete();
  endfunction

  function automatic void add_window(input longint unsigned lo, input longint unsigned hi, input int key,
                                     input logic [NUM_IDS-1:0] id_mask);
    window_t window;
    window.lo = lo;
    window.hi = hi;
    window.key = key;
    window.id_mask = id_mask;
    window.first_write = -1;
    window.last_write = -1;
    windows.push_back(window);
  endfunction

  // NV12 and P010 output buffers of every job so far; reference reads must come from the tiled copy
  function automatic void add_output_buffer(input longint unsigned lo, input longint unsigned hi);
    output_lo.push_back(lo);
    output_hi.push_back(hi);
  endfunction

  function automatic void remove_windows(input int key);
    for (int i = windows.size() - 1; i >= 0; i--) begin
      if (windows[i].key == key) windows.delete(i);
    end
    for (int i = copy_buffers.size() - 1; i >= 0; i--) begin
      if (copy_buffers[i].key == key) copy_buffers.delete(i);
    end
    forget_copy(key);
  endfunction

  // the tiled reference copy of a job, a window for write ID 0 whose bursts are also kept for take_copy
  function automatic void add_copy_buffer(input int key, input longint unsigned base, input longint unsigned luma_bytes,
                                          input longint unsigned chroma_bytes, input int unsigned pitch);
    copy_buffer_t buffer;
    add_window(base, base + luma_bytes + chroma_bytes, key, 16'h0001);
    buffer.key = key;
    buffer.base = base;
    buffer.luma_bytes = luma_bytes;
    buffer.chroma_bytes = chroma_bytes;
    buffer.pitch = pitch;
    copy_buffers.push_back(buffer);
  endfunction

  function automatic void forget_copy(input int key);
    int unsigned numbers [$];
    foreach (copy_bursts[n]) if (copy_bursts[n].key == key) numbers.push_back(n);
    foreach (numbers[i]) copy_bursts.delete(numbers[i]);
  endfunction

  function automatic longint first_write(input int key);
    longint first = -1;
    foreach (windows[i]) begin
      if (windows[i].key == key && windows[i].first_write >= 0 &&
          (first < 0 || windows[i].first_write < first)) first = windows[i].first_write;
    end
    return first;
  endfunction

  function automatic longint last_write(input int key);
    longint last = -1;
    foreach (windows[i]) if (windows[i].key == key && windows[i].last_write > last) last = windows[i].last_write;
    return last;
  endfunction

  function automatic int outstanding_reads();
    int count = 0;
    for (int i = 0; i < NUM_IDS; i++) count += read_q[i].size();
    return count;
  endfunction

  function automatic int read_limit(input int id);
    if (id == 0) return 8;
    if (id == 1 || id == 2) return 4;
    if (id >= 8) return 6;
    return 0;
  endfunction

  function automatic bit overlaps(input longint unsigned lo, input longint unsigned hi,
                                  input longint unsigned a, input longint unsigned b);
    return (a < hi) && (lo < b);
  endfunction

  function automatic void fail(input string text);
    errors++;
    $error("axi memory: %s", text);
  endfunction

  // address checks common to AR and AW
  function automatic void check_request(input string channel, input logic [ID_W-1:0] id,
                                        input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                        input logic [2:0] size, input logic [1:0] burst,
                                        input logic [3:0] cache, input logic [2:0] prot);
    longint unsigned start = longint'(addr);
    longint unsigned bytes = (longint'(len) + 1) * BEAT_BYTES;
    if (burst != 2'b01) fail($sformatf("%s id %0d addr %h: burst %0d is not INCR", channel, id, addr, burst));
    if (size != 3'(BEAT_SHIFT)) fail($sformatf("%s id %0d addr %h: size %0d is not a full beat", channel, id, addr, size));
    if (int'(len) >= MAX_BEATS) fail($sformatf("%s id %0d addr %h: %0d beats exceed 16", channel, id, addr, len + 1));
    if (addr[BEAT_SHIFT-1:0] != '0) fail($sformatf("%s id %0d addr %h: not beat aligned", channel, id, addr));
    if ((start >> 12) != ((start + bytes - 1) >> 12))
      fail($sformatf("%s id %0d addr %h len %0d: crosses a 4 KB boundary", channel, id, addr, len));
    if (int'(len) == MAX_BEATS - 1) cover_long_bursts++;
    if (((start + bytes) & 64'hfff) == 0) cover_4k_end++;
    if (cache != 4'b0011) fail($sformatf("%s id %0d addr %h: cache %b, expected 0011", channel, id, addr, cache));
    if (prot != 3'b000) fail($sformatf("%s id %0d addr %h: prot %b, expected 000", channel, id, addr, prot));
  endfunction

  // error responses for a number of bursts of an ID range that touch an address range, each counting its bursts
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    bit              on_read;
    int unsigned     id_lo;
    int unsigned     id_hi;
    int unsigned     left;
    int unsigned     hits;
    logic [1:0]      resp;
  } shot_t;

  shot_t      shots [$];
  logic [1:0] shot_answer;

  function automatic int add_shot(input longint unsigned lo, input longint unsigned hi, input bit on_read,
                                  input int unsigned id_lo, input int unsigned id_hi, input int unsigned bursts,
                                  input logic [1:0] resp);
    shot_t shot;
    shot.lo = lo;
    shot.hi = hi;
    shot.on_read = on_read;
    shot.id_lo = id_lo;
    shot.id_hi = id_hi;
    shot.left = bursts;
    shot.hits = 0;
    shot.resp = resp;
    shots.push_back(shot);
    return shots.size() - 1;
  endfunction

  function automatic logic [1:0] take_shot(input bit on_read, input logic [ID_W-1:0] id, input longint unsigned lo,
                                           input longint unsigned hi);
    shot_answer = 2'b00;
    foreach (shots[i]) begin
      if (shot_answer == 2'b00 && shots[i].left > 0 && shots[i].on_read == on_read && int'(id) >= shots[i].id_lo &&
          int'(id) <= shots[i].id_hi && overlaps(shots[i].lo, shots[i].hi, lo, hi)) begin
        shots[i].left--;
        shots[i].hits++;
        shot_answer = shots[i].resp;
      end
    end
    return shot_answer;
  endfunction

  function automatic void accept_read();
    read_t read;
    longint unsigned lo = longint'(i_araddr);
    longint unsigned hi = lo + (longint'(i_arlen) + 1) * BEAT_BYTES;
    check_request("AR", i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot);
    read.id = i_arid;
    read.addr = lo;
    read.len = int'(i_arlen);
    read.beat = 0;
    read.due = now + longint'($urandom_range(latency_max, latency_min));
    read.resp = 2'b00;
    read.hold = 1'b0;
    foreach (faults[i]) begin
      if (faults[i].on_read && overlaps(faults[i].lo, faults[i].hi, lo, hi)) begin
        read.resp = faults[i].resp;
        read.hold = faults[i].hold;
      end
    end
    if (take_shot(1'b1, i_arid, lo, hi) != 2'b00) read.resp = shot_answer;
    if (read.resp != 2'b00) bus_faults_given++;
    if (check_ref_reads && i_arid >= 8) begin
      foreach (output_lo[i])
        if (overlaps(output_lo[i], output_hi[i], lo, hi))
          fail($sformatf("AR id %0d addr %h len %0d: a reference read inside an output picture buffer", i_arid,
                         i_araddr, i_arlen));
    end
    reads_by_id[i_arid]++;
    read_q[i_arid].push_back(read);
    if (read_q[i_arid].size() == read_limit(int'(i_arid))) cover_id_at_limit++;
    if (read_q[i_arid].size() > read_limit(int'(i_arid)))
      fail($sformatf("AR id %0d: %0d reads outstanding, the limit is %0d", i_arid, read_q[i_arid].size(),
                     read_limit(int'(i_arid))));
    if (outstanding_reads() > TOTAL_READS)
      fail($sformatf("AR: %0d reads outstanding, above %0d", outstanding_reads(), TOTAL_READS));
  endfunction

  function automatic void accept_write_address();
    write_t write;
    check_request("AW", i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot);
    if (int'(i_awid) > 2) fail($sformatf("AW id %0d is not a write ID", i_awid));
    write.id = i_awid;
    write.addr = longint'(i_awaddr);
    write.len = int'(i_awlen);
    write.beat = 0;
    write.resp = 2'b00;
    write.gap = 0;
    write.copy = -1;
    if (i_awid == 0) begin
      foreach (copy_buffers[i]) begin
        longint unsigned base = copy_buffers[i].base;
        if (write.copy < 0 && write.addr >= base &&
            write.addr < base + copy_buffers[i].luma_bytes + copy_buffers[i].chroma_bytes) begin
          copy_burst_t burst;
          burst.key = copy_buffers[i].key;
          burst.chroma = write.addr >= base + copy_buffers[i].luma_bytes;
          burst.offset = write.addr - base - (burst.chroma ? copy_buffers[i].luma_bytes : 0);
          burst.beats = write.len + 1;
          foreach (burst.strobes[beat]) burst.strobes[beat] = '0;
          copy_bursts[copy_count] = burst;
          write.copy = int'(copy_count);
          copy_count++;
        end
      end
    end
    foreach (faults[i]) begin
      if (faults[i].on_write && overlaps(faults[i].lo, faults[i].hi, write.addr,
                                         write.addr + (longint'(write.len) + 1) * BEAT_BYTES))
        write.resp = faults[i].resp;
    end
    if (take_shot(1'b0, i_awid, write.addr, write.addr + (longint'(write.len) + 1) * BEAT_BYTES) != 2'b00)
      write.resp = shot_answer;
    write_q.push_back(write);
  endfunction

  // every strobed byte must fall in a window of the current jobs that admits the write ID
  function automatic void check_beat(input write_t write, input longint unsigned addr,
                                     input logic [DATA_W/8-1:0] strb);
    int hit;
    int first_bad = -1;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (strb[lane]) begin
        hit = -1;
        foreach (windows[i]) begin
          if (hit < 0 && addr + longint'(lane) >= windows[i].lo && addr + longint'(lane) < windows[i].hi &&
              windows[i].id_mask[write.id]) hit = i;
        end
        if (hit < 0 && first_bad < 0) first_bad = lane;
        if (hit >= 0) begin
          if (windows[hit].first_write < 0) windows[hit].first_write = now;
          windows[hit].last_write = now;
        end
      end
    end
    if (first_bad >= 0 && check_windows)
      fail($sformatf("W id %0d: byte %h written outside every buffer of the current jobs",
                     write.id, addr + longint'(first_bad)));
  endfunction

  // match buffered data beats to accepted addresses in order
  function automatic void drain_writes();
    while (write_q.size() > 0 && wbeat_q.size() > 0) begin
      wbeat_t beat = wbeat_q.pop_front();
      longint unsigned addr = write_q[0].addr + longint'(write_q[0].beat) * BEAT_BYTES;
      longint unsigned line = addr >> BEAT_SHIFT;
      bit last_expected = write_q[0].beat == write_q[0].len;
      check_beat(write_q[0], addr, beat.strb);
      if (write_q[0].copy >= 0 && copy_bursts.exists(write_q[0].copy) && write_q[0].beat < MAX_BEATS)
        copy_bursts[write_q[0].copy].strobes[write_q[0].beat] = beat.strb;
      if (beat.strb != '0 && beat.strb != '1) cover_partial_beats++;
      if (track_writes && write_q[0].id == 0) begin
        for (int lane = 0; lane < BEAT_BYTES; lane++)
          if (beat.strb[lane]) begin
            longint unsigned byte_addr = addr + longint'(lane);
            if (write_hits.exists(byte_addr)) write_hits[byte_addr]++;
            else write_hits[byte_addr] = 1;
          end
      end
      if (beat.strb != '0) begin
        if (!lines.exists(line)) lines[line] = '0;
        for (int lane = 0; lane < BEAT_BYTES; lane++)
          if (beat.strb[lane] && write_q[0].resp == 2'b00) lines[line][8*lane +: 8] = beat.data[8*lane +: 8];
      end
      if (beat.last != last_expected)
        fail($sformatf("W id %0d addr %h: WLAST %0d on beat %0d of %0d", write_q[0].id, addr, beat.last,
                       write_q[0].beat + 1, write_q[0].len + 1));
      write_beats++;
      write_q[0].beat++;
      write_q[0].gap = 0;
      if (write_q[0].beat > write_q[0].len) begin
        bresp_t rsp;
        rsp.resp = write_q[0].resp;
        rsp.due = now + longint'($urandom_range(bresp_max, bresp_min));
        if (rsp.resp != 2'b00) bus_faults_given++;
        bresp_q[write_q[0].id].push_back(rsp);
        void'(write_q.pop_front());
        gap_flagged = 1'b0;
      end
    end
  endfunction

  // how often each byte of a region was written since the last call; the region is then forgotten
  function automatic void take_hits(input longint unsigned base, input int unsigned bytes_per_row,
                                    input int unsigned rows, input int unsigned pitch,
                                    output int unsigned missing, output int unsigned repeated);
    missing = 0;
    repeated = 0;
    for (int unsigned y = 0; y < rows; y++) begin
      for (int unsigned x = 0; x < bytes_per_row; x++) begin
        longint unsigned byte_addr = base + longint'(y) * pitch + longint'(x);
        if (!write_hits.exists(byte_addr)) missing++;
        else begin
          if (write_hits[byte_addr] > 1) repeated++;
          write_hits.delete(byte_addr);
        end
      end
    end
  endfunction

  function automatic string copy_burst_text(input copy_burst_t burst, input int unsigned pitch);
    longint unsigned tile_row_bytes = 8 * longint'(pitch);
    return $sformatf("%s plane, tile (%0d,%0d), first place %0d, %0d beats", burst.chroma ? "CbCr" : "luma",
                     (burst.offset % tile_row_bytes) / 256, burst.offset / tile_row_bytes, (burst.offset % 256) / 32,
                     burst.beats);
  endfunction

  // the bursts into a job's reference copy against its picture, row_bytes wide and rows high in luma; the bursts
  // are then forgotten. The testbench does not read the SPS, so the bands are taken for whichever CTB size of 16,
  // 32 and 64 gives the fewest faults.
  function automatic int unsigned take_copy(input int key, input int unsigned row_bytes, input int unsigned rows,
                                            output string first_fault);
    int unsigned sizes [3] = '{16, 32, 64};
    int unsigned band_faults [3] = '{0, 0, 0};
    string band_first [3];
    int unsigned best = 0;
    int unsigned pitch = 0;
    int unsigned bursts = 0;
    int unsigned missing = 0;
    int unsigned repeated = 0;
    int unsigned outside = 0;
    string outside_first = "";
    logic [31:0] written [longint unsigned];
    bit found = 1'b0;
    first_fault = "";
    foreach (copy_buffers[i]) if (copy_buffers[i].key == key && !found) begin
      pitch = copy_buffers[i].pitch;
      found = 1'b1;
    end
    if (!found) begin
      first_fault = "no reference copy is known for the job";
      return 1;
    end

    // each burst holds the rows of one area that lie in one tile row
    foreach (copy_bursts[n]) begin
      copy_burst_t burst = copy_bursts[n];
      int unsigned plane_rows = burst.chroma ? rows / 2 : rows;
      int unsigned tile_y = int'(burst.offset / (8 * longint'(pitch)));
      int unsigned tile_x = int'((burst.offset % (8 * longint'(pitch))) / 256);
      int unsigned top = 8 * tile_y + int'(burst.offset % 256) / 32;
      if (burst.key != key) continue;
      bursts++;
      foreach (sizes[s]) begin
        int unsigned band_top;
        int unsigned band_bottom;
        if (top >= plane_rows || 32 * tile_x >= row_bytes) begin
          band_faults[s]++;
          if (band_faults[s] == 1) band_first[s] = {copy_burst_text(burst, pitch), ", outside the picture"};
          continue;
        end
        tb_nv_pkg::copy_band(burst.chroma, top, sizes[s], plane_rows, (rows + sizes[s] - 1) / sizes[s], band_top,
                             band_bottom);
        if (top != band_top || top + burst.beats - 1 != band_bottom) begin
          band_faults[s]++;
          if (band_faults[s] == 1)
            band_first[s] = $sformatf("%s: rows %0d to %0d, where %0dx%0d CTBs give the band of rows %0d to %0d",
                                      copy_burst_text(burst, pitch), top, top + burst.beats - 1, sizes[s], sizes[s],
                                      band_top, band_bottom);
        end
      end

      // strobes by row and tile column
      for (int unsigned beat = 0; beat < burst.beats && beat < MAX_BEATS; beat++) begin
        int unsigned row = top + beat;
        longint unsigned position = {burst.chroma, 33'(row), 30'(tile_x)};
        logic [31:0] in_picture = '0;
        logic [31:0] strobes = burst.strobes[beat];
        if (row < plane_rows)
          for (int b = 0; b < 32; b++) in_picture[b] = 32 * tile_x + b < row_bytes;
        if ((strobes & ~in_picture) != '0) begin
          if (outside == 0)
            outside_first = $sformatf("%s: %0d strobed bytes of row %0d outside the picture",
                                      copy_burst_text(burst, pitch), $countones(strobes & ~in_picture), row);
          outside += $countones(strobes & ~in_picture);
        end
        if (!written.exists(position)) written[position] = '0;
        repeated += $countones(written[position] & strobes);
        written[position] |= strobes & in_picture;
      end
    end

    // every byte of the picture written once, none outside it
    for (int plane = 0; plane < 2; plane++) begin
      int unsigned plane_rows = plane == 1 ? rows / 2 : rows;
      for (int unsigned row = 0; row < plane_rows; row++)
        for (int unsigned tile_x = 0; 32 * tile_x < row_bytes; tile_x++) begin
          longint unsigned position = {1'(plane), 33'(row), 30'(tile_x)};
          logic [31:0] in_picture = '0;
          for (int b = 0; b < 32; b++) in_picture[b] = 32 * tile_x + b < row_bytes;
          if (!written.exists(position)) missing += $countones(in_picture);
          else missing += $countones(in_picture & ~written[position]);
        end
    end
    forget_copy(key);

    for (int s = 1; s < 3; s++) if (band_faults[s] < band_faults[best]) best = s;
    copy_pictures_checked++;
    copy_bursts_checked += longint'(bursts);
    if (band_faults[best] != 0)
      first_fault = $sformatf("%s (faults with CTB sizes 16, 32 and 64: %0d, %0d, %0d)", band_first[best],
                              band_faults[0], band_faults[1], band_faults[2]);
    else if (outside != 0) first_fault = outside_first;
    else if (repeated != 0 || missing != 0)
      first_fault = $sformatf("%0d bytes of the %0dx%0d-byte picture written more than once and %0d never written",
                              repeated, row_bytes, rows, missing);
    return band_faults[best] + (outside != 0) + (repeated != 0) + (missing != 0);
  endfunction

  function automatic void report();
    $display("memory: %0d read beats, %0d write beats, %0d error responses given", read_beats, write_beats,
             bus_faults_given);
    $display("memory: %0d reference-copy bursts of %0d pictures held to their bands", copy_bursts_checked,
             copy_pictures_checked);
    $display("memory cover: %0d reads to an ID's limit, %0d 16-beat bursts, %0d bursts ending on 4 KB, %0d partial beats, %0d interleaved beats, %0d resets in flight",
             cover_id_at_limit, cover_long_bursts, cover_4k_end, cover_partial_beats, cover_interleaved,
             cover_reset_in_flight);
  endfunction

  function automatic bit stall_draw();
    return $urandom_range(99, 0) < backpressure;
  endfunction

  // choose the next read beat: one ID's reads in order, IDs in any order
  function automatic int pick_read();
    int candidates [$];
    for (int id = 0; id < NUM_IDS; id++) begin
      if (read_q[id].size() > 0 && !read_q[id][0].hold && read_q[id][0].due <= now) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic int pick_bresp();
    int candidates [$];
    for (int id = 0; id < NUM_IDS; id++) begin
      if (bresp_q[id].size() > 0 && bresp_q[id][0].due <= now) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic void present_read(input int id);
    read_t read = read_q[id][0];
    longint unsigned line = (read.addr >> BEAT_SHIFT) + longint'(read.beat);
    o_rvalid <= 1'b1;
    o_rid <= ID_W'(id);
    o_rdata <= (read.resp == 2'b00 && lines.exists(line)) ? lines[line] : '0;
    o_rresp <= read.resp;
    o_rlast <= read.beat == read.len;
  endfunction

  always @(posedge i_clk) begin
    now++;
    if (!i_rst_n) begin
      if (!in_reset && (outstanding_reads() > 0 || write_q.size() > 0)) cover_reset_in_flight++;
      for (int id = 0; id < NUM_IDS; id++) begin
        read_q[id].delete();
        bresp_q[id].delete();
      end
      write_q.delete();
      wbeat_q.delete();
      read_cur = -1;
      gap_flagged = 1'b0;
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_rvalid <= 1'b0;
      o_bvalid <= 1'b0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      ar_stall <= 1'b0;
      aw_stall <= 1'b0;
      w_stall <= 1'b0;
      // a synchronous reset takes effect at the first edge, so the check starts with the second reset cycle
      if (in_reset && (i_arvalid || i_awvalid || i_wvalid)) fail("a valid is high during reset");
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      // stability of stalled requests
      if (ar_stall && (!i_arvalid || i_arid != ar_id_q || i_araddr != ar_addr_q || i_arlen != ar_len_q))
        fail("AR dropped or changed while stalled");
      if (aw_stall && (!i_awvalid || i_awid != aw_id_q || i_awaddr != aw_addr_q || i_awlen != aw_len_q))
        fail("AW dropped or changed while stalled");
      if (w_stall && (!i_wvalid || i_wdata != w_data_q || i_wstrb != w_strb_q || i_wlast != w_last_q))
        fail("W dropped or changed while stalled");
      if (o_rvalid && !i_rready) fail("RREADY low while read data is offered");
      ar_stall <= i_arvalid && !o_arready;
      aw_stall <= i_awvalid && !o_awready;
      w_stall <= i_wvalid && !o_wready;
      ar_id_q <= i_arid;
      ar_addr_q <= i_araddr;
      ar_len_q <= i_arlen;
      aw_id_q <= i_awid;
      aw_addr_q <= i_awaddr;
      aw_len_q <= i_awlen;
      w_data_q <= i_wdata;
      w_strb_q <= i_wstrb;
      w_last_q <= i_wlast;

      // handshakes of this edge
      if (i_arvalid && o_arready) accept_read();
      if (i_awvalid && o_awready) accept_write_address();
      if (i_wvalid && o_wready) begin
        wbeat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        wbeat_q.push_back(beat);
        if (wbeat_q.size() > 256) fail("more than 256 write beats without an address");
      end

      // the address was issued only once its data could follow
      if (write_q.size() > 0 && wbeat_q.size() == 0 && !i_wvalid) begin
        write_q[0].gap++;
        if (write_q[0].gap > W_GAP_LIMIT && !gap_flagged) begin
          gap_flagged = 1'b1;
          fail($sformatf("AW id %0d addr %h issued, but its data stalled for %0d cycles", write_q[0].id,
                         write_q[0].addr, write_q[0].gap));
        end
      end
      drain_writes();

      // read data
      if (o_rvalid && i_rready) begin
        read_beats++;
        read_q[o_rid][0].beat++;
        if (read_q[o_rid][0].beat > read_q[o_rid][0].len) begin
          void'(read_q[o_rid].pop_front());
          read_cur = -1;
        end
      end
      if (!(o_rvalid && !i_rready)) begin
        int id;
        o_rvalid <= 1'b0;
        if (!stall_draw()) begin
          id = (read_cur >= 0 && !interleave) ? read_cur : pick_read();
          if (id >= 0 && read_cur >= 0 && id != read_cur && read_q[read_cur].size() > 0 &&
              read_q[read_cur][0].beat > 0) cover_interleaved++;
          if (id >= 0) begin
            read_cur = id;
            present_read(id);
          end
        end
      end

      // write responses
      if (o_bvalid && i_bready) void'(bresp_q[o_bid].pop_front());
      if (!(o_bvalid && !i_bready)) begin
        int id;
        o_bvalid <= 1'b0;
        if (!stall_draw()) begin
          id = pick_bresp();
          if (id >= 0) begin
            o_bvalid <= 1'b1;
            o_bid <= ID_W'(id);
            o_bresp <= bresp_q[id][0].resp;
          end
        end
      end

      o_arready <= !stall_draw();
      o_awready <= !stall_draw();
      o_wready <= !stall_draw();
    end
  end

endmodule
