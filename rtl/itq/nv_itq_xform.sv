module nv_itq_xform
  import nv_pkg::*;
  import nv_itq_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  // a transformed block takes a coefficient slot at its header
  input  logic                   i_open,
  input  logic [1:0]             i_open_slot,
  input  tu_desc_t               i_open_desc,
  output logic [COEF_SLOTS-1:0]  o_slot_busy,
  // scaled coefficients, four rows of four
  input  logic                   i_wr_en,
  input  logic [1:0]             i_wr_slot,
  input  logic [2:0]             i_wr_group_x,
  input  logic [2:0]             i_wr_group_y,
  input  val16_t [3:0][3:0]      i_wr_data,
  input  logic                   i_wr_last,
  // a block cut short by an abort
  input  logic                   i_close,
  input  logic [1:0]             i_close_slot,
  // residual rows, eight a beat
  output logic                   o_row_valid,
  input  logic                   i_row_pop,
  output logic [8*RESID_W-1:0]   o_row
);

  localparam int unsigned ROW_DEPTH  = 16;
  localparam int unsigned CREDIT_W   = $clog2(ROW_DEPTH + 1);
  localparam int unsigned ROW_W      = 8 * RESID_W;
  localparam int unsigned COL_TAG_W  = 8;
  localparam int unsigned COEF_DEPTH = COEF_SLOTS * 32;
  localparam int unsigned TP_SLOTS   = 4;
  localparam int unsigned TP_DEPTH   = TP_SLOTS * 128;

  logic [COEF_SLOTS-1:0]       slot_busy_r;
  logic [COEF_SLOTS-1:0]       slot_ready_r;
  logic [COEF_SLOTS-1:0][63:0] group_map_r;
  tu_desc_t [COEF_SLOTS-1:0]   coef_desc_r;

  assign o_slot_busy = slot_busy_r;

  always_ff @(posedge i_clk) begin
    if (i_open) begin
      coef_desc_r[i_open_slot] <= i_open_desc;
    end
  end

  // column pass control
  logic        col_active_r;
  logic        col_active_nxt;
  logic [1:0]  col_slot_r;
  logic [1:0]  col_slot_nxt;
  logic [1:0]  col_tp_r;
  logic [1:0]  col_tp_nxt;
  logic [4:0]  col_c_r;
  logic [4:0]  col_c_nxt;
  logic [1:0]  col_k_r;
  logic [1:0]  col_k_nxt;
  logic [2:0]  col_log2_r;
  xform_e      col_mode_r;
  logic [2:0]  col_log2;
  xform_e      col_mode;
  logic        col_start;
  logic        col_issue;
  logic        col_issue_last;
  logic [4:0]  col_c_max;
  logic        col_small;
  logic [1:0]  col_k_max;
  logic [1:0]  col_gap_r;
  logic [1:0]  col_gap_nxt;

  logic [TP_SLOTS-1:0] tp_busy_r;
  logic [TP_SLOTS-1:0] tp_ready_r;
  tu_desc_t [TP_SLOTS-1:0] tp_desc_r;

  // coefficient read alignment
  logic        col_rd_valid_r;
  logic        col_rd_first_r;
  logic        col_rd_last_r;
  logic [1:0]  col_rd_k_r;
  logic [4:0]  col_rd_c_r;
  logic        col_rd_lastcol_r;
  logic [1:0]  col_rd_tp_r;
  logic        col_rd_mask_low_r;
  logic        col_rd_mask_high_r;
  logic [2:0]  col_rd_log2_r;
  xform_e      col_rd_mode_r;

  // a TU starts right after the previous one's last read, unless the previous
  // vectors drain over more cycles than the new ones take to accumulate
  assign col_start      = !col_active_r && slot_ready_r[col_slot_r] && !tp_busy_r[col_tp_r]
                       && col_gap_r <= col_k_max;
  assign col_issue      = col_active_r || col_start;
  assign col_log2       = col_active_r ? col_log2_r : coef_desc_r[col_slot_r].log2;
  assign col_mode       = col_active_r ? col_mode_r : coef_desc_r[col_slot_r].mode;
  assign col_small      = col_log2 == 3'd2;
  assign col_c_max      = col_small ? 5'd2 : 5'((1 << col_log2) - 1);
  assign col_k_max      = col_log2 <= 3'd3 ? 2'd0 : 2'((1 << (col_log2 - 3'd3)) - 1);
  assign col_issue_last = col_issue && col_c_r == col_c_max && col_k_r == col_k_max;

  always_comb begin
    col_active_nxt = col_active_r;
    col_slot_nxt   = col_slot_r;
    col_tp_nxt     = col_tp_r;
    col_c_nxt      = col_c_r;
    col_k_nxt      = col_k_r;
    col_gap_nxt    = col_gap_r == '0 ? '0 : col_gap_r - 1'b1;
    if (col_issue) begin
      col_active_nxt = 1'b1;
      if (col_k_r == col_k_max) begin
        col_k_nxt = '0;
        col_c_nxt = col_c_r + (col_small ? 5'd2 : 5'd1);
      end else begin
        col_k_nxt = col_k_r + 1'b1;
      end
      if (col_issue_last) begin
        col_active_nxt = 1'b0;
        col_c_nxt      = '0;
        col_k_nxt      = '0;
        col_slot_nxt   = col_slot_r == 2'(COEF_SLOTS - 1) ? '0 : col_slot_r + 1'b1;
        col_gap_nxt    = col_k_max;
        col_tp_nxt     = col_tp_r == 2'(TP_SLOTS - 1) ? '0 : col_tp_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_active_r <= 1'b0;
      col_slot_r   <= '0;
      col_tp_r     <= '0;
      col_c_r      <= '0;
      col_k_r      <= '0;
      col_gap_r    <= '0;
      col_rd_valid_r   <= 1'b0;
    end else begin
      col_gap_r    <= col_gap_nxt;
      col_active_r <= col_active_nxt;
      col_slot_r   <= col_slot_nxt;
      col_tp_r     <= col_tp_nxt;
      col_c_r      <= col_c_nxt;
      col_k_r      <= col_k_nxt;
      col_rd_valid_r   <= col_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_start) begin
      col_log2_r <= col_log2;
      col_mode_r <= col_mode;
    end
    if (col_issue) begin
      col_rd_first_r     <= col_k_r == '0;
      col_rd_last_r      <= col_k_r == col_k_max;
      col_rd_k_r         <= col_k_r;
      col_rd_c_r         <= col_c_r;
      col_rd_lastcol_r   <= col_c_r == col_c_max;
      col_rd_tp_r        <= col_tp_r;
      col_rd_log2_r      <= col_log2;
      col_rd_mode_r      <= col_mode;
      col_rd_mask_low_r  <= group_map_r[col_slot_r][{col_k_r, 1'b0, col_c_r[4:2]}];
      col_rd_mask_high_r <= group_map_r[col_slot_r][{col_k_r, 1'b1, col_c_r[4:2]}];
    end
  end

  // coefficient buffer: bank = row mod 8, word = four columns
  logic [7:0]        coef_rd_en;
  logic [7:0][6:0]   coef_rd_addr;
  logic [7:0][63:0]  coef_rd_data;
  logic [7:0]        coef_wr_en;
  logic [7:0][6:0]   coef_wr_addr;
  logic [7:0][63:0]  coef_wr_data;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      coef_rd_en[b]   = col_issue && (b < 4 || col_log2 != 3'd2);
      coef_rd_addr[b] = {col_slot_r, col_c_r[4:2], col_k_r};
      coef_wr_en[b]   = i_wr_en && (b / 4 == int'(i_wr_group_y[0]));
      coef_wr_addr[b] = {i_wr_slot, i_wr_group_x, i_wr_group_y[2:1]};
      coef_wr_data[b] = i_wr_data[b % 4];
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_coef_bank
    nv_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(COEF_DEPTH)
    ) u_coef_ram (
      .i_clk(i_clk),
      .i_rd_en(coef_rd_en[b]),
      .i_rd_addr(coef_rd_addr[b]),
      .o_rd_data(coef_rd_data[b]),
      .i_wr_en(coef_wr_en[b]),
      .i_wr_addr(coef_wr_addr[b]),
      .i_wr_data(coef_wr_data[b])
    );
  end

  // column pass
  val16_t [7:0] col_in;
  logic         col_out_valid;
  val16_t [7:0] col_out;
  logic [1:0]   col_out_beat;
  logic         col_out_last;
  logic [COL_TAG_W-1:0] col_out_tag;

  // a 4x4 block reads columns c and c + 1 of its one group, from banks 0 to 3
  always_comb begin
    logic [1:0] column;
    for (int i = 0; i < 8; i++) begin
      column = col_rd_c_r[1:0] + 2'(i / 4);
      if (col_rd_log2_r == 3'd2) begin
        col_in[i] = coef_rd_data[i % 4][16*column +: 16];
        if (!col_rd_mask_low_r) begin
          col_in[i] = '0;
        end
      end else begin
        col_in[i] = coef_rd_data[i][16*col_rd_c_r[1:0] +: 16];
        if ((i < 4 && !col_rd_mask_low_r) || (i >= 4 && !col_rd_mask_high_r)) begin
          col_in[i] = '0;
        end
      end
    end
  end

  nv_itq_pass #(
    .TAG_W(COL_TAG_W)
  ) u_column (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(col_rd_valid_r),
    .i_x(col_in),
    .i_k0({col_rd_k_r, 3'b000}),
    .i_first(col_rd_first_r),
    .i_last(col_rd_last_r),
    .i_log2(col_rd_log2_r),
    .i_mode(col_rd_mode_r),
    .i_shift(4'd7),
    .i_tag({col_rd_lastcol_r, col_rd_tp_r, col_rd_c_r}),
    .o_valid(col_out_valid),
    .o_y(col_out),
    .o_beat(col_out_beat),
    .o_last(col_out_last),
    .o_tag(col_out_tag)
  );

  // transpose buffer: bank = (row + column) mod 8
  logic [7:0]        tp_rd_en;
  logic [7:0][8:0]   tp_rd_addr;
  logic [7:0][15:0]  tp_rd_data;
  logic [7:0]        tp_wr_en;
  logic [7:0][8:0]   tp_wr_addr;
  logic [7:0][15:0]  tp_wr_data;
  logic              col_out_small;

  assign col_out_small = tp_desc_r[col_out_tag[6:5]].log2 == 3'd2;

  // a 4x4 block sits in bank {row[0], (row + column) mod 4} at word row instead, so that two columns
  // (column pass) and two rows (row pass) of it each touch every bank once
  always_comb begin
    logic [2:0] lane;
    logic [4:0] row;
    logic [1:0] first_row;
    logic [1:0] second_row;
    for (int b = 0; b < 8; b++) begin
      first_row  = 2'(b) - col_out_tag[1:0];
      second_row = first_row - 2'd1;
      if (col_out_small) begin
        if (first_row[0] == 1'(b / 4)) begin
          lane = {1'b0, first_row};
        end else begin
          lane = {1'b1, second_row};
        end
        row = {3'b000, lane[1:0]};
        tp_wr_addr[b] = {col_out_tag[6:5], row, 2'b00};
      end else begin
        lane = 3'(b) - col_out_tag[2:0];
        row  = {col_out_beat, lane};
        tp_wr_addr[b] = {col_out_tag[6:5], row, col_out_tag[4:3]};
      end
      tp_wr_en[b]   = col_out_valid;
      tp_wr_data[b] = col_out[lane];
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_tp_bank
    nv_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(TP_DEPTH)
    ) u_tp_ram (
      .i_clk(i_clk),
      .i_rd_en(tp_rd_en[b]),
      .i_rd_addr(tp_rd_addr[b]),
      .o_rd_data(tp_rd_data[b]),
      .i_wr_en(tp_wr_en[b]),
      .i_wr_addr(tp_wr_addr[b]),
      .i_wr_data(tp_wr_data[b])
    );
  end

  // row pass control
  logic        row_active_r;
  logic        row_active_nxt;
  logic [1:0]  row_tp_r;
  logic [1:0]  row_tp_nxt;
  logic [4:0]  row_r_r;
  logic [4:0]  row_r_nxt;
  logic [1:0]  row_m_r;
  logic [1:0]  row_m_nxt;
  tu_desc_t    row_desc_r;
  tu_desc_t    row_desc;
  logic        row_go;
  logic        row_issue;
  logic        row_issue_last;
  logic [4:0]  row_r_max;
  logic        row_small;
  logic [1:0]  row_m_max;
  logic [1:0]  row_gap_r;
  logic [1:0]  row_gap_nxt;
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] credit_nxt;

  logic        row_rd_valid_r;
  logic        row_rd_first_r;
  logic        row_rd_last_r;
  logic [1:0]  row_rd_m_r;
  logic [2:0]  row_rd_rot_r;
  logic        row_rd_final_r;
  tu_desc_t    row_rd_desc_r;

  logic        row_queue_push;
  logic        row_queue_ready;
  logic        row_queue_valid;
  logic        row_queue_pop;
  logic [ROW_W-1:0] row_queue_head;
  logic [$clog2(ROW_DEPTH+1)-1:0] row_queue_count;

  assign row_go         = row_active_r || (tp_ready_r[row_tp_r] && row_gap_r <= row_m_max);
  assign row_desc       = row_active_r ? row_desc_r : tp_desc_r[row_tp_r];
  assign row_small      = row_desc.log2 == 3'd2;
  assign row_r_max      = row_small ? 5'd2 : 5'((1 << row_desc.log2) - 1);
  assign row_m_max      = row_desc.log2 <= 3'd3 ? 2'd0 : 2'((1 << (row_desc.log2 - 3'd3)) - 1);
  // every beat read takes a credit for the output beat it will become
  assign row_issue      = row_go && credit_r != '0;
  assign row_issue_last = row_issue && row_r_r == row_r_max && row_m_r == row_m_max;

  always_comb begin
    row_active_nxt = row_active_r;
    row_tp_nxt     = row_tp_r;
    row_r_nxt      = row_r_r;
    row_m_nxt      = row_m_r;
    credit_nxt     = credit_r;
    row_gap_nxt    = row_gap_r == '0 ? '0 : row_gap_r - 1'b1;
    if (row_issue) begin
      row_active_nxt = 1'b1;
      credit_nxt = credit_nxt - 1'b1;
      if (row_m_r == row_m_max) begin
        row_m_nxt = '0;
        row_r_nxt = row_r_r + (row_small ? 5'd2 : 5'd1);
      end else begin
        row_m_nxt = row_m_r + 1'b1;
      end
      if (row_issue_last) begin
        row_active_nxt = 1'b0;
        row_r_nxt      = '0;
        row_m_nxt      = '0;
        row_tp_nxt     = row_tp_r == 2'(TP_SLOTS - 1) ? '0 : row_tp_r + 1'b1;
        row_gap_nxt    = row_m_max;
      end
    end
    if (row_queue_pop) begin
      credit_nxt = credit_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_active_r <= 1'b0;
      row_tp_r     <= '0;
      row_r_r      <= '0;
      row_m_r      <= '0;
      credit_r     <= CREDIT_W'(ROW_DEPTH);
      row_gap_r    <= '0;
      row_rd_valid_r   <= 1'b0;
    end else begin
      row_gap_r    <= row_gap_nxt;
      row_active_r <= row_active_nxt;
      row_tp_r     <= row_tp_nxt;
      row_r_r      <= row_r_nxt;
      row_m_r      <= row_m_nxt;
      credit_r     <= credit_nxt;
      row_rd_valid_r   <= row_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_issue && !row_active_r) begin
      row_desc_r <= row_desc;
    end
    if (row_issue) begin
      row_rd_first_r <= row_m_r == '0;
      row_rd_last_r  <= row_m_r == row_m_max;
      row_rd_m_r     <= row_m_r;
      row_rd_rot_r   <= row_r_r[2:0];
      row_rd_final_r <= row_issue_last;
      row_rd_desc_r  <= row_desc;
    end
  end

  // a 4x4 block reads rows r (banks 0 to 3) and r + 1 (banks 4 to 7)
  always_comb begin
    for (int b = 0; b < 8; b++) begin
      tp_rd_en[b] = row_issue;
      if (row_small) begin
        tp_rd_addr[b] = {row_tp_r, row_r_r + 5'(b / 4), 2'b00};
      end else begin
        tp_rd_addr[b] = {row_tp_r, row_r_r, row_m_r};
      end
    end
  end

  // row pass
  val16_t [7:0] row_in;
  logic         row_out_valid;
  val16_t [7:0] row_out;
  logic [1:0]   row_out_beat;
  logic         row_out_last;
  logic         row_out_final;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      if (row_rd_desc_r.log2 == 3'd2) begin
        row_in[i] = tp_rd_data[{1'(i / 4), 2'(i % 4 + i / 4) + row_rd_rot_r[1:0]}];
      end else begin
        row_in[i] = tp_rd_data[3'(i) + row_rd_rot_r];
      end
    end
  end

  nv_itq_pass #(
    .TAG_W(1)
  ) u_row (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(row_rd_valid_r),
    .i_x(row_in),
    .i_k0({row_rd_m_r, 3'b000}),
    .i_first(row_rd_first_r),
    .i_last(row_rd_last_r),
    .i_log2(row_rd_desc_r.log2),
    .i_mode(row_rd_desc_r.mode),
    .i_shift(row_rd_desc_r.row_shift),
    .i_tag(row_rd_final_r),
    .o_valid(row_out_valid),
    .o_y(row_out),
    .o_beat(row_out_beat),
    .o_last(row_out_last),
    .o_tag(row_out_final)
  );

  assign row_queue_push = row_out_valid;

  nv_fifo #(
    .WIDTH(ROW_W),
    .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(row_queue_push),
    .o_push_ready(row_queue_ready),
    .i_push_data(row_out),
    .o_pop_valid(row_queue_valid),
    .i_pop_ready(row_queue_pop),
    .o_pop_data(row_queue_head),
    .o_count(row_queue_count)
  );

  // slot flags and group maps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r  <= '0;
      slot_ready_r <= '0;
      tp_busy_r    <= '0;
      tp_ready_r   <= '0;
    end else begin
      if (i_open) begin
        slot_busy_r[i_open_slot] <= 1'b1;
      end
      if (i_wr_last) begin
        slot_ready_r[i_wr_slot] <= 1'b1;
      end
      if (i_close) begin
        slot_ready_r[i_close_slot] <= 1'b1;
      end
      if (col_issue_last) begin
        slot_busy_r[col_slot_r]  <= 1'b0;
        slot_ready_r[col_slot_r] <= 1'b0;
      end
      if (col_start) begin
        tp_busy_r[col_tp_r] <= 1'b1;
      end
      if (col_out_valid && col_out_last && col_out_tag[COL_TAG_W-1]) begin
        tp_ready_r[col_out_tag[6:5]] <= 1'b1;
      end
      if (row_issue_last) begin
        tp_busy_r[row_tp_r]  <= 1'b0;
        tp_ready_r[row_tp_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_map_r <= '0;
    end else begin
      if (i_open) begin
        group_map_r[i_open_slot] <= '0;
      end
      if (i_wr_en) begin
        group_map_r[i_wr_slot][{i_wr_group_y, i_wr_group_x}] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (col_start) begin
      tp_desc_r[col_tp_r] <= coef_desc_r[col_slot_r];
    end
  end

  assign o_row_valid = row_queue_valid;
  assign o_row       = row_queue_head;
  assign row_queue_pop    = i_row_pop;

`ifndef SYNTHESIS
  property p_row_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) row_queue_push |-> row_queue_ready;
  endproperty
  assert property (p_row_fifo_room);

  property p_credit_bound;
    @(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(ROW_DEPTH) && int'(row_queue_count) <= ROW_DEPTH;
  endproperty
  assert property (p_credit_bound);

  // the final row of a TU leaves the row pass before the next TU's rows
  property p_row_final_last;
    @(posedge i_clk) disable iff (!i_rst_n) (row_out_valid && row_out_final && row_out_last) |=> !row_out_valid || row_out_beat == '0;
  endproperty
  assert property (p_row_final_last);

  // a slot is opened only when it is free
  property p_open_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_open |-> !slot_busy_r[i_open_slot];
  endproperty
  assert property (p_open_free);
`endif

endmodule
