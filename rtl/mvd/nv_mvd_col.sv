module nv_mvd_col
  import nv_pkg::*;
  import nv_axi_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,
  // CTB sequence; of the CTU records only positions and addresses are read
  input  logic               i_head_ctu,
  /* verilator lint_off UNUSEDSIGNAL */
  input  ctu_info_t          i_head,
  input  logic               i_take,
  input  ctu_info_t          i_ctu,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic               i_running,
  input  logic               i_params,
  input  logic               i_slice_col,
  output logic               o_take_ok,
  output logic               o_ready,
  output logic               o_tmvp,
  // collocated picture
  input  job_t               i_job,
  input  ref_pic_t           i_col_pic,
  input  logic [2:0]         i_log2_ctb,
  input  logic [X_W-1:0]     i_width,
  input  logic [Y_W-1:0]     i_height,
  input  watermark_t         i_wm,
  output logic               o_req_valid,
  input  logic               i_req_ready,
  output mem_rd_req_t        o_req,
  input  logic               i_data_valid,
  input  mem_rd_data_t       i_data,
  // entries read by the PU derivation
  input  logic               i_rd_en,
  input  logic [4:0]         i_rd_addr,
  output mf_entry_t          o_rd_entry
);

  localparam int unsigned BUF_DEPTH = 32;
  localparam int unsigned PEND_DEPTH = CREDITS_MOTION;
  localparam int unsigned ENTRY_BITS = 128;

  typedef enum logic [1:0] {
    C_IDLE,
    C_WAIT,
    C_ISSUE,
    C_DRAIN
  } col_state_e;

  typedef struct packed {
    logic [3:0] dest;
  } pend_t;

  col_state_e state_r;
  col_state_e state_nxt;

  logic               fetch_start;
  logic               fetch_bank;
  logic               fetch_cancel;
  logic [CTB_X_W-1:0] fetch_x;
  logic [CTB_Y_W-1:0] fetch_y;
  logic               read_bank_r;
  logic               idle;
  logic               waiting;

  // geometry of the CTU's motion rows
  logic [2:0]          rows_r;
  logic [1:0]          row_r;
  logic [8:0]          x16_base_r;
  logic [8:0]          y16_base_r;
  logic [8:0]          entries_r;
  addr_t               row_addr_r;
  logic [1:0]          beat_r;
  logic [2:0]          beats_left_r;
  logic [Y_W:0]        rows_needed_r;
  logic [PITCH_W-1:0]  stride_r;
  addr_t               mf_base_r;
  logic                in_flight_r;
  job_t                pic_job_r;
  job_t                job_r;
  logic                bank_r;

  logic [8:0]  x16_base;
  logic [8:0]  y16_base;
  logic [4:0]  n16;
  logic [8:0]  row_entries;
  logic [8:0]  col_entries;
  logic [8:0]  entries;
  logic [8:0]  rows_in_pic;
  logic [2:0]  rows;
  logic [Y_W:0] ctb_bottom;

  assign n16         = 5'd1 << (i_log2_ctb - 3'd4);
  assign x16_base    = 9'(fetch_x) << (i_log2_ctb - 3'd4);
  assign y16_base    = 9'(fetch_y) << (i_log2_ctb - 3'd4);
  assign row_entries = 9'((i_width + 13'd15) >> 4);
  assign rows_in_pic = 9'((i_height + 12'd15) >> 4);
  assign col_entries = row_entries - x16_base;
  assign entries     = col_entries < 9'(n16) + 9'd1 ? col_entries : 9'(n16) + 9'd1;
  assign rows        = rows_in_pic - y16_base < 9'(n16) ? 3'(rows_in_pic - y16_base) : 3'(n16);
  assign ctb_bottom  = (Y_W + 1)'(fetch_y + 1'b1) << i_log2_ctb;

  // beats of one row and of the burst that stays inside a 4 KB page
  logic [2:0]  row_beats;
  logic [2:0]  page_beats;
  logic [2:0]  burst_beats;
  addr_t       burst_addr;
  logic        wm_block;
  logic [24:0] row_offset;

  assign row_offset  = 25'(y16_base_r) * 25'(stride_r);

  assign row_beats   = 3'(((x16_base_r + entries_r - 9'd1) >> 1) - (x16_base_r >> 1) + 9'd1);
  assign burst_addr  = row_addr_r + addr_t'({beat_r, 5'd0});
  assign page_beats  = burst_addr[11:5] > 7'd124 ? 3'(8'd128 - 8'(burst_addr[11:5])) : 3'd4;
  assign burst_beats = beats_left_r < page_beats ? beats_left_r : page_beats;
  // a watermark of a third job may name a picture written ahead of the collocated one, so the fetch waits for it
  assign wm_block    = in_flight_r && i_wm.active
                       && (i_wm.job == pic_job_r ? i_wm.mf_rows < rows_needed_r : i_wm.job != job_r);

  // reads in flight, in order on the port
  logic  pend_push;
  logic  pend_ready;
  logic  pend_valid;
  logic  pend_pop;
  pend_t pend_head;
  logic [$clog2(PEND_DEPTH+1)-1:0] pend_count;
  logic [1:0] beat_in_r;

  nv_fifo #(
    .WIDTH($bits(pend_t)),
    .DEPTH(PEND_DEPTH)
  ) u_pending (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(pend_push),
    .o_push_ready(pend_ready),
    .i_push_data({row_r, beat_r}),
    .o_pop_valid(pend_valid),
    .i_pop_ready(pend_pop),
    .o_pop_data(pend_head),
    .o_count(pend_count)
  );

  assign o_req_valid = state_r == C_ISSUE && pend_ready;
  assign o_req.job    = job_r;
  assign o_req.sub_id = '0;
  assign o_req.addr   = burst_addr;
  assign o_req.len    = 4'(burst_beats - 3'd1);
  assign pend_push    = o_req_valid && i_req_ready;
  assign pend_pop     = i_data_valid && i_data.last;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      C_IDLE: begin
        if (fetch_start) begin
          state_nxt = C_WAIT;
        end
      end
      // a prefetch of a CTB that does not come next is dropped while it has read nothing
      C_WAIT: begin
        if (fetch_cancel) begin
          state_nxt = C_IDLE;
        end else if (rows_r == '0) begin
          state_nxt = C_DRAIN;
        end else if (!wm_block) begin
          state_nxt = C_ISSUE;
        end
      end
      C_ISSUE: begin
        if (pend_push && beats_left_r == burst_beats && 3'(row_r) + 3'd1 == rows_r) begin
          state_nxt = C_DRAIN;
        end
      end
      C_DRAIN: begin
        if (pend_count == '0) begin
          state_nxt = C_IDLE;
        end
      end
      default: state_nxt = C_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= C_IDLE;
      beat_in_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (i_data_valid) begin
        beat_in_r <= i_data.last ? '0 : beat_in_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == C_IDLE && fetch_start) begin
      mf_base_r     <= i_col_pic.mf_base;
      in_flight_r   <= i_col_pic.in_flight;
      pic_job_r     <= i_col_pic.job;
      job_r         <= i_job;
      bank_r        <= fetch_bank;
      rows_r        <= rows;
      row_r         <= '0;
      beat_r        <= '0;
      x16_base_r    <= x16_base;
      y16_base_r    <= y16_base;
      entries_r     <= entries;
      stride_r      <= PITCH_W'((PITCH_W'(i_width) + PITCH_W'(63)) >> 6) << 6;
      rows_needed_r <= ctb_bottom < (Y_W + 1)'(i_height) ? ctb_bottom : (Y_W + 1)'(i_height);
    end else if (state_r == C_WAIT) begin
      row_addr_r   <= mf_base_r + addr_t'(row_offset) + addr_t'({x16_base_r[8:1], 5'd0});
      beats_left_r <= row_beats;
    end else if (pend_push) begin
      if (beats_left_r == burst_beats) begin
        row_r        <= row_r + 1'b1;
        beat_r       <= '0;
        row_addr_r   <= row_addr_r + addr_t'(stride_r);
        beats_left_r <= row_beats;
      end else begin
        beat_r       <= beat_r + 2'(burst_beats);
        beats_left_r <= beats_left_r - burst_beats;
      end
    end
  end

  // prefetch buffer: word {bank, row, beat}, two entries a word
  logic [4:0]  wr_addr;
  logic [4:0]  rd_addr;
  logic [255:0] rd_word;
  logic        rd_half_r;

  assign wr_addr = {bank_r, pend_head.dest + 4'(beat_in_r)};
  assign rd_addr = {read_bank_r, i_rd_addr[4:1]};

  nv_ram_1r1w #(
    .WIDTH(256),
    .DEPTH(BUF_DEPTH)
  ) u_buffer (
    .i_clk(i_clk),
    .i_rd_en(i_rd_en),
    .i_rd_addr(rd_addr),
    .o_rd_data(rd_word),
    .i_wr_en(i_data_valid),
    .i_wr_addr(wr_addr),
    .i_wr_data(i_data.error ? '0 : i_data.data)
  );

  always_ff @(posedge i_clk) begin
    rd_half_r <= i_rd_addr[0];
  end

  assign o_rd_entry  = mf_entry_t'(rd_half_r ? rd_word[ENTRY_BITS +: $bits(mf_entry_t)] : rd_word[0 +: $bits(mf_entry_t)]);
  assign idle      = state_r == C_IDLE;
  assign waiting   = state_r == C_WAIT;

  logic unused_bits;
  assign unused_bits = ^{i_wm.sample_rows, i_data.sub_id, i_col_pic, rd_word[255:ENTRY_BITS+$bits(mf_entry_t)],
                         rd_word[ENTRY_BITS-1:$bits(mf_entry_t)]};


  // the CTB's own fetch, then a prefetch of the CTB expected next into the other bank
  logic               col_needed;
  logic               tmvp_r;
  logic               pre_start;
  logic               pre_issued_r;
  logic               pre_valid_r;
  logic               pre_hit;
  logic               fetch_current_r;
  logic [CTB_X_W-1:0] pre_x_r;
  logic [CTB_Y_W-1:0] pre_y_r;
  logic               next_valid;
  logic [CTB_X_W-1:0] next_x;
  logic [CTB_Y_W-1:0] next_y;
  logic [X_W:0]       next_x0;
  logic [Y_W:0]       next_y0;

  assign col_needed = i_slice_col && !i_head.concealed;
  assign next_x0    = ((X_W + 1)'(i_ctu.ctb_x) + 1'b1) << i_log2_ctb;
  assign next_y0    = ((Y_W + 1)'(i_ctu.ctb_y) + 1'b1) << i_log2_ctb;

  // the next CTB in raster order; at a tile boundary the guess is wrong and the CTB is fetched when it comes
  always_comb begin
    next_valid = 1'b1;
    next_x     = i_ctu.ctb_x + 1'b1;
    next_y     = i_ctu.ctb_y;
    if (next_x0 >= (X_W + 1)'(i_width)) begin
      next_x     = '0;
      next_y     = i_ctu.ctb_y + 1'b1;
      next_valid = next_y0 < (Y_W + 1)'(i_height);
    end
  end

  assign pre_hit      = pre_valid_r && pre_x_r == i_head.ctb_x && pre_y_r == i_head.ctb_y;
  assign pre_start    = !pre_issued_r && i_slice_col && next_valid && idle && i_running;
  assign o_take_ok    = !col_needed || pre_hit || idle;
  assign fetch_start  = pre_start || (i_take && col_needed && !pre_hit);
  assign fetch_bank   = ~read_bank_r;
  assign fetch_x      = pre_start ? next_x : i_head.ctb_x;
  assign fetch_y      = pre_start ? next_y : i_head.ctb_y;
  // a prefetch of a CTB that does not come next is dropped while it has read nothing
  assign fetch_cancel = i_head_ctu && waiting && !(col_needed && pre_hit);
  assign o_ready      = idle;
  assign o_tmvp       = tmvp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tmvp_r          <= 1'b0;
      read_bank_r     <= 1'b0;
      pre_valid_r     <= 1'b0;
      pre_issued_r    <= 1'b0;
      fetch_current_r <= 1'b0;
    end else begin
      // a missing collocated picture gives no temporal candidates
      if (i_take) begin
        tmvp_r          <= col_needed;
        pre_valid_r     <= 1'b0;
        pre_issued_r    <= 1'b0;
        fetch_current_r <= col_needed;
        if (col_needed) begin
          read_bank_r <= ~read_bank_r;
        end
      end else if (pre_start) begin
        pre_valid_r     <= 1'b1;
        pre_issued_r    <= 1'b1;
        fetch_current_r <= 1'b0;
      end else if (i_params) begin
        pre_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pre_start) begin
      pre_x_r <= next_x;
      pre_y_r <= next_y;
    end
  end

`ifndef SYNTHESIS
  property p_one_fetch;
    @(posedge i_clk) disable iff (!i_rst_n) fetch_start |-> idle;
  endproperty
  assert property (p_one_fetch);

  // the CTB's own entries are all in before its PUs read them
  property p_own_entries;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (idle || !fetch_current_r);
  endproperty
  assert property (p_own_entries);

  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_req_valid && !i_req_ready) |=> (o_req_valid && $stable(o_req));
  endproperty
  assert property (p_req_stable);

  property p_cancel_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) fetch_cancel |-> (state_r == C_WAIT && pend_count == '0);
  endproperty
  assert property (p_cancel_waiting);

  // the PUs read the other bank than the one being filled
  property p_bank_apart;
    @(posedge i_clk) disable iff (!i_rst_n) (i_rd_en && state_r != C_IDLE) |-> read_bank_r != bank_r;
  endproperty
  assert property (p_bank_apart);

  property p_data_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> pend_valid;
  endproperty
  assert property (p_data_expected);
`endif

endmodule
