module nv_bsdma_ring #(
  parameter int unsigned WORDS = 256
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_alloc,
  input  nv_pkg::job_t                i_alloc_job,
  input  logic [nv_pkg::OFFSET_W-1:0] i_alloc_offset,
  input  logic                        i_alloc_marker,
  output logic                        o_free,
  input  logic                        i_wr,
  input  logic [2:0]                  i_wr_count,
  input  logic [31:0]                 i_wr_bytes,
  input  logic [3:0]                  i_wr_epb,
  input  logic [1:0]                  i_wr_pending_zeros,
  input  logic                        i_close,
  output logic                        o_wr_ready,
  input  logic [5:0]                  i_advance,
  input  logic                        i_done,
  output logic                        o_done,
  output nv_pkg::ring_port_t          o_port,
  output nv_pkg::ring_port_t          o_port_nxt
);

  import nv_pkg::*;

  localparam int unsigned RING_ADDR_W = $clog2(WORDS);
  localparam int unsigned WPTR_W     = RING_ADDR_W + 1;
  localparam int unsigned WORD_W     = 64;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned RAM_W      = WORD_W + WORD_BYTES;
  localparam int unsigned STAGE      = 16;
  localparam int unsigned SHIFT_W    = 192;
  localparam int unsigned CNT_W      = 8;
  localparam int unsigned WINDOW_W   = 32;

  // type shown for a NAL unit without header bytes, outside the VCL range
  localparam logic [5:0]  NO_HEADER_TYPE = 6'h3F;

  // ring state
  logic                    alloc_r;
  logic                    marker_r;
  logic                    done_r;
  logic                    closing_r;
  logic                    closed_r;
  job_t                    job_r;
  logic [OFFSET_W-1:0]     offset_r;
  logic [5:0]              nal_type_r;
  logic [2:0]              tid_r;
  logic [1:0]              header_bytes_r;

  // write side: bytes staged until a whole word is known to belong to the RBSP
  logic [7:0]              stage_r [STAGE];
  logic [STAGE-1:0]        stage_epb_r;
  logic [4:0]              stage_cnt_r;
  logic [4:0]              stage_fill;
  logic [1:0]              pending_zeros_r;
  logic [WPTR_W-1:0]       wr_words_r;
  logic [6:0]              last_bits_r;
  logic [4:0]              committed;
  logic                    word_full;
  logic                    word_final;
  logic                    ring_space;
  logic                    wr_go;
  logic [4:0]              keep_base;
  logic [WORD_W-1:0]       wr_data;
  logic [WORD_BYTES-1:0]   wr_epb;

  // read side: one-port RAM feeding a 192-bit shift register whose top 32 bits are the window
  logic [WPTR_W-1:0]       rd_words_r;
  logic                    inflight_r;
  logic [6:0]              inflight_bits_r;
  logic                    rd_go;
  logic [RAM_W-1:0]        ram_rdata;
  logic [SHIFT_W-1:0]      bits_r;
  logic [SHIFT_W-1:0]      bits_ins;
  logic [SHIFT_W-1:0]      flags_r;
  logic [SHIFT_W-1:0]      flags_ins;
  logic [CNT_W-1:0]        bit_cnt_r;
  logic [CNT_W-1:0]        bit_cnt_base;
  logic [CNT_W-1:0]        bit_cnt_step;
  logic [5:0]              avail_step [64];
  logic [2:0]              passed_step [64];
  logic [BITPOS_W-1:0]     bit_pos_r;
  logic [BITPOS_W-1:0]     bit_pos_step;
  logic [OFFSET_W-1:0]     removed_r;
  logic [OFFSET_W-1:0]     removed_base;
  logic [OFFSET_W-1:0]     removed_step;
  logic [5:0]              avail_r;
  logic                    reading;

  // next state of the registers the read port shows
  logic                    alloc_nxt;
  logic                    marker_nxt;
  logic                    done_nxt;
  logic                    closing_nxt;
  logic                    closed_nxt;
  logic [4:0]              stage_cnt_nxt;
  logic [1:0]              pending_zeros_nxt;
  logic [WPTR_W-1:0]       wr_words_nxt;
  logic [WPTR_W-1:0]       rd_words_nxt;
  logic                    inflight_nxt;
  logic [CNT_W-1:0]        bit_cnt_nxt;
  logic [5:0]              avail_nxt;
  logic [BITPOS_W-1:0]     bit_pos_nxt;
  logic [OFFSET_W-1:0]     removed_nxt;
  logic [1:0]              header_bytes_nxt;
  logic [SHIFT_W-1:0]      bits_nxt;
  logic [SHIFT_W-1:0]      flags_nxt;
  job_t                    job_nxt;
  logic [OFFSET_W-1:0]     offset_nxt;
  logic [5:0]              nal_type_nxt;
  logic [2:0]              tid_nxt;

  assign o_free     = !alloc_r;
  assign o_done     = done_r;
  assign reading    = alloc_r && !marker_r && !done_r;

  // write side
  assign committed  = stage_cnt_r - 5'(pending_zeros_r);
  assign word_full  = committed >= 5'(WORD_BYTES);
  assign word_final = closing_r && stage_cnt_r != '0 && stage_cnt_r <= 5'(WORD_BYTES);
  assign ring_space = (wr_words_r - rd_words_r) < WPTR_W'(WORDS);
  assign wr_go      = reading && (word_full || word_final) && ring_space && !rd_go;
  assign keep_base  = !wr_go ? stage_cnt_r : word_final ? 5'd0 : stage_cnt_r - 5'(WORD_BYTES);
  assign o_wr_ready = alloc_r && !closing_r && !closed_r && (stage_cnt_r <= 5'(STAGE - 4) || done_r);

  always_comb begin
    for (int k = 0; k < WORD_BYTES; k++) begin
      if (5'(k) < stage_cnt_r) begin
        wr_data[WORD_W-1-8*k -: 8] = stage_r[k];
        wr_epb[WORD_BYTES-1-k]     = stage_epb_r[k];
      end else begin
        wr_data[WORD_W-1-8*k -: 8] = '0;
        wr_epb[WORD_BYTES-1-k]     = 1'b0;
      end
    end
  end

  always_comb begin
    stage_fill = keep_base + 5'(i_wr ? i_wr_count : 3'd0);
    if (i_wr && i_close) begin
      stage_fill = stage_fill - 5'(i_wr_pending_zeros);
    end
    if (done_r) begin
      stage_fill = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < STAGE; k++) begin
      if (5'(k) < keep_base) begin
        if (wr_go) begin
          stage_r[k]     <= stage_r[(k + WORD_BYTES) % STAGE];
          stage_epb_r[k] <= stage_epb_r[(k + WORD_BYTES) % STAGE];
        end
      end else if (i_wr && 5'(k) < keep_base + 5'(i_wr_count)) begin
        stage_r[k]     <= i_wr_bytes[8*(2'(5'(k) - keep_base)) +: 8];
        stage_epb_r[k] <= i_wr_epb[2'(5'(k) - keep_base)];
      end
    end
  end

  // read side
  assign rd_go = reading && rd_words_r != wr_words_r
                 && (32'(bit_cnt_r) + (inflight_r ? 32'(WORD_W) : 32'd0)) <= 32'(SHIFT_W - 2 * WORD_W);

  // the consumer's advance arrives late, so every sum it feeds is prepared for each advance and selected
  always_comb begin
    logic [SHIFT_W-1:0]  word_bits;
    logic [SHIFT_W-1:0]  word_flags;
    logic [WINDOW_W-1:0] flag_window;
    logic [2:0]          octet_count [WINDOW_W/8+1];
    logic [2:0]          passed;
    logic [6:0]          pos_low;
    logic [3:0]          removed_low;

    word_bits  = '0;
    word_flags = '0;
    if (inflight_r) begin
      word_bits[SHIFT_W-1 -: WORD_W] = ram_rdata[RAM_W-1 -: WORD_W];
      for (int k = 0; k < WORD_BYTES; k++) begin
        word_flags[SHIFT_W-1-8*k] = ram_rdata[WORD_BYTES-1-k];
      end
    end
    bits_ins  = bits_r | (word_bits >> bit_cnt_r);
    flags_ins = flags_r | (word_flags >> bit_cnt_r);

    // emulation-prevention bytes whose first RBSP bit the pointer reaches, for each advance, counted by
    // octets of the window so that the counts stay shallow
    flag_window = flags_ins[SHIFT_W-2 -: WINDOW_W];
    octet_count[0] = '0;
    for (int m = 1; m <= WINDOW_W / 8; m++) begin
      octet_count[m] = octet_count[m-1] + 3'($countones(flag_window[WINDOW_W-8*(m-1)-1 -: 8]));
    end
    for (int j = 0; j < 64; j++) begin
      passed_step[j] = octet_count[j > WINDOW_W ? WINDOW_W / 8 : j / 8];
      for (int k = 8 * (j / 8); k < j && k < WINDOW_W; k++) begin
        passed_step[j] = passed_step[j] + 3'(flag_window[WINDOW_W-1-k]);
      end
    end
    passed = passed_step[i_advance];

    removed_base = removed_r + OFFSET_W'(bit_cnt_r == '0 && inflight_r && flags_ins[SHIFT_W-1]);
    removed_low  = {1'b0, removed_base[2:0]} + 4'(passed);
    removed_step = {removed_low[3] ? removed_base[OFFSET_W-1:3] + 1'b1 : removed_base[OFFSET_W-1:3],
                    removed_low[2:0]};

    pos_low      = {1'b0, bit_pos_r[5:0]} + 7'(i_advance);
    bit_pos_step = {pos_low[6] ? bit_pos_r[BITPOS_W-1:6] + 1'b1 : bit_pos_r[BITPOS_W-1:6], pos_low[5:0]};

    bit_cnt_base = bit_cnt_r + (inflight_r ? CNT_W'(inflight_bits_r) : '0);
    bit_cnt_step = bit_cnt_base - CNT_W'(i_advance);
    // an advance beyond the window breaks a_advance_in_window, so those entries only repeat the last
    for (int j = 0; j < 64; j++) begin
      avail_step[j] = bit_cnt_base >= CNT_W'(WINDOW_W + (j > WINDOW_W ? WINDOW_W : j)) ? 6'(WINDOW_W)
                      : 6'(bit_cnt_base - CNT_W'(j > WINDOW_W ? WINDOW_W : j));
    end
  end

  // next state
  always_comb begin
    alloc_nxt         = alloc_r;
    marker_nxt        = marker_r;
    done_nxt          = done_r;
    closing_nxt       = closing_r;
    closed_nxt        = closed_r;
    stage_cnt_nxt     = stage_cnt_r;
    pending_zeros_nxt = pending_zeros_r;
    wr_words_nxt      = wr_words_r;
    rd_words_nxt      = rd_words_r;
    inflight_nxt      = inflight_r;
    bit_cnt_nxt       = bit_cnt_r;
    avail_nxt         = avail_r;
    bit_pos_nxt       = bit_pos_r;
    removed_nxt       = removed_r;
    header_bytes_nxt  = header_bytes_r;

    if (!i_rst_n || i_alloc) begin
      alloc_nxt         = i_rst_n;
      marker_nxt        = i_rst_n && i_alloc_marker;
      done_nxt          = 1'b0;
      closing_nxt       = 1'b0;
      closed_nxt        = i_rst_n && i_alloc_marker;
      stage_cnt_nxt     = '0;
      pending_zeros_nxt = '0;
      wr_words_nxt      = '0;
      rd_words_nxt      = '0;
      inflight_nxt      = 1'b0;
      bit_cnt_nxt       = '0;
      avail_nxt         = '0;
      bit_pos_nxt       = '0;
      removed_nxt       = '0;
      header_bytes_nxt  = '0;
    end else begin
      if (alloc_r && i_done) begin
        done_nxt = 1'b1;
      end
      if (done_r) begin
        pending_zeros_nxt = '0;
      end
      if (done_r && (closed_r || marker_r)) begin
        alloc_nxt = 1'b0;
      end

      // staging and closing
      stage_cnt_nxt = stage_fill;
      if (i_wr) begin
        pending_zeros_nxt = i_close || done_r ? 2'd0 : i_wr_pending_zeros;
        if (i_close) begin
          if (done_r || stage_fill == '0) begin
            closed_nxt = 1'b1;
          end else begin
            closing_nxt = 1'b1;
          end
        end
        if (3'(header_bytes_r) + i_wr_count >= 3'd2) begin
          header_bytes_nxt = 2'd2;
        end else begin
          header_bytes_nxt = header_bytes_r + 2'(i_wr_count);
        end
      end
      if (closing_r && (done_r || (wr_go && word_final))) begin
        closing_nxt = 1'b0;
        closed_nxt  = 1'b1;
      end
      if (wr_go) begin
        wr_words_nxt = wr_words_r + 1'b1;
      end

      // reader
      if (rd_go) begin
        rd_words_nxt = rd_words_r + 1'b1;
      end
      inflight_nxt = rd_go;
      if (reading) begin
        bit_cnt_nxt = bit_cnt_step;
        avail_nxt   = avail_step[i_advance];
        bit_pos_nxt = bit_pos_step;
        removed_nxt = removed_step;
      end
    end
  end

  // datapath next state. The shift register is cleared at allocation, because words are ORed in.
  always_comb begin
    bits_nxt     = bits_ins << i_advance;
    flags_nxt    = flags_ins << i_advance;
    job_nxt      = job_r;
    offset_nxt   = offset_r;
    nal_type_nxt = nal_type_r;
    tid_nxt      = tid_r;
    if (i_alloc) begin
      bits_nxt     = '0;
      flags_nxt    = '0;
      job_nxt      = i_alloc_job;
      offset_nxt   = i_alloc_offset;
      nal_type_nxt = NO_HEADER_TYPE;
      tid_nxt      = '0;
    end else if (i_wr && i_wr_count != '0) begin
      if (header_bytes_r == 2'd0) begin
        nal_type_nxt = i_wr_bytes[6:1];
        if (i_wr_count >= 3'd2) begin
          tid_nxt = i_wr_bytes[10:8];
        end
      end else if (header_bytes_r == 2'd1) begin
        tid_nxt = i_wr_bytes[2:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_r         <= alloc_nxt;
    marker_r        <= marker_nxt;
    done_r          <= done_nxt;
    closing_r       <= closing_nxt;
    closed_r        <= closed_nxt;
    stage_cnt_r     <= stage_cnt_nxt;
    pending_zeros_r <= pending_zeros_nxt;
    wr_words_r      <= wr_words_nxt;
    rd_words_r      <= rd_words_nxt;
    inflight_r      <= inflight_nxt;
    bit_cnt_r       <= bit_cnt_nxt;
    avail_r         <= avail_nxt;
    bit_pos_r       <= bit_pos_nxt;
    removed_r       <= removed_nxt;
    header_bytes_r  <= header_bytes_nxt;
  end

  always_ff @(posedge i_clk) begin
    bits_r     <= bits_nxt;
    flags_r    <= flags_nxt;
    job_r      <= job_nxt;
    offset_r   <= offset_nxt;
    nal_type_r <= nal_type_nxt;
    tid_r      <= tid_nxt;
    if (rd_go) begin
      inflight_bits_r <= closed_r && rd_words_r + 1'b1 == wr_words_r ? last_bits_r : 7'(WORD_W);
    end
    if (wr_go) begin
      last_bits_r <= word_final ? 7'({stage_cnt_r, 3'b000}) : 7'(WORD_W);
    end else if (i_alloc || (i_wr && i_close && !closing_r && stage_fill == '0)) begin
      last_bits_r <= 7'(WORD_W);
    end
  end

  nv_ram_1p #(
    .WIDTH(RAM_W),
    .DEPTH(WORDS)
  ) u_ram (
    .i_clk(i_clk),
    .i_en(rd_go || wr_go),
    .i_we(wr_go),
    .i_addr(rd_go ? rd_words_r[RING_ADDR_W-1:0] : wr_words_r[RING_ADDR_W-1:0]),
    .i_wdata({wr_data, wr_epb}),
    .o_rdata(ram_rdata)
  );

  always_comb begin
    o_port                   = '0;
    o_port.valid             = alloc_r && (header_bytes_r == 2'd2 || closed_r);
    o_port.window            = bits_r[SHIFT_W-1 -: WINDOW_W];
    o_port.avail             = avail_r;
    o_port.nal_end           = closed_r && rd_words_r == wr_words_r && !inflight_r;
    o_port.bit_pos           = bit_pos_r;
    o_port.removed           = removed_r;
    o_port.nal_offset        = offset_r;
    o_port.nal_type          = nal_type_r;
    o_port.temporal_id_plus1 = tid_r;
    o_port.job_end           = marker_r;
    o_port.job               = job_r;
  end

  // the port as it will be after this edge, for a registered copy outside the ring
  always_comb begin
    o_port_nxt                   = '0;
    o_port_nxt.valid             = alloc_nxt && (header_bytes_nxt == 2'd2 || closed_nxt);
    o_port_nxt.window            = bits_nxt[SHIFT_W-1 -: WINDOW_W];
    o_port_nxt.avail             = avail_nxt;
    o_port_nxt.nal_end           = closed_nxt && rd_words_nxt == wr_words_nxt && !inflight_nxt;
    o_port_nxt.bit_pos           = bit_pos_nxt;
    o_port_nxt.removed           = removed_nxt;
    o_port_nxt.nal_offset        = offset_nxt;
    o_port_nxt.nal_type          = nal_type_nxt;
    o_port_nxt.temporal_id_plus1 = tid_nxt;
    o_port_nxt.job_end           = marker_nxt;
    o_port_nxt.job               = job_nxt;
  end

`ifndef SYNTHESIS
`ifndef FORMAL
  // reference copy of every byte the ring accepted, indexed by its position in the NAL unit. The proof states
  // the same property for one arbitrary position, which is cheaper for the solver than this copy.
  localparam int unsigned SHADOW   = 1 << $clog2(WORDS * WORD_BYTES + 64);
  localparam int unsigned SH_IDX_W = $clog2(SHADOW);

  logic [7:0]          shadow_r [SHADOW];
  logic [31:0]         shadow_count_r;
  logic [39:0]         shadow_bytes;
  logic [31:0]         shadow_window;
  logic [31:0]         shadow_mask;
  logic                shadow_check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_alloc) begin
      shadow_count_r <= '0;
    end else if (i_wr && !done_r) begin
      shadow_count_r <= shadow_count_r + 32'(i_wr_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr && !done_r && !i_alloc) begin
      for (int k = 0; k < 4; k++) begin
        if (3'(k) < i_wr_count) begin
          shadow_r[SH_IDX_W'(shadow_count_r + 32'(k))] <= i_wr_bytes[8*k +: 8];
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 5; k++) begin
      shadow_bytes[39-8*k -: 8] = shadow_r[SH_IDX_W'(bit_pos_r[31:3] + 29'(k))];
    end
    shadow_window = 32'((shadow_bytes << bit_pos_r[2:0]) >> 8);
    shadow_mask   = avail_r == 6'd0 ? 32'd0 : ~(32'hFFFF_FFFF >> avail_r);
    shadow_check  = alloc_r && !marker_r && !done_r;
  end

  // every bit shown in the window is the RBSP bit at the read pointer, in order
  a_ring_order: assert property (@(posedge i_clk)
    !i_rst_n || !shadow_check || ((o_port.window ^ shadow_window) & shadow_mask) == 32'd0);
`endif

  a_no_overrun: assert property (@(posedge i_clk)
    !i_rst_n || (wr_words_r - rd_words_r) <= WPTR_W'(WORDS));

  a_shift_bound: assert property (@(posedge i_clk)
    !i_rst_n || (bit_cnt_r <= CNT_W'(SHIFT_W) && 8'(avail_r) <= bit_cnt_r));

  a_advance_in_window: assert property (@(posedge i_clk)
    !i_rst_n || !reading || i_advance <= avail_r);

  a_stage_bound: assert property (@(posedge i_clk)
    !i_rst_n || (stage_cnt_r <= 5'(STAGE) && 5'(pending_zeros_r) <= stage_cnt_r));
`endif

endmodule
