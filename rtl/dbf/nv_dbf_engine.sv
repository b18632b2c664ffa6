module nv_dbf_engine
  import nv_pkg::*;
  import nv_dbf_pkg::*;
#(
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_start,
  input  map_t                          i_map,
  input  ctu_ctx_t                      i_ctx,
  output logic                          o_busy,
  output logic                          o_done,
  // working store of the set being filtered
  output logic [7:0]                    o_luma_rd_en,
  output logic [7:0][7:0]               o_luma_rd_addr,
  input  luma_word_t [7:0]              i_luma_rd_data,
  output logic [7:0]                    o_luma_wr_en,
  output logic [7:0][7:0]               o_luma_wr_addr,
  output luma_word_t [7:0]              o_luma_wr_data,
  output logic [7:0]                    o_chroma_rd_en,
  output logic [7:0][5:0]               o_chroma_rd_addr,
  input  chroma_word_t [7:0]            i_chroma_rd_data,
  output logic [7:0]                    o_chroma_wr_en,
  output logic [7:0][5:0]               o_chroma_wr_addr,
  output chroma_word_t [7:0]            o_chroma_wr_data
);

  localparam int unsigned LUMA_INFO_W      = 1 + 7 + 5;
  localparam int unsigned CHROMA_INFO_W    = 1 + 6 + 4 + 4 * 2 * 2 * 2 * SAMPLE_W;

  typedef enum logic [2:0] {
    E_IDLE,
    E_PREFILL,
    E_VPASS,
    E_VDRAIN,
    E_HPASS,
    E_HDRAIN,
    E_WRITEBACK
  } state_e;

  state_e state_r;
  state_e state_nxt;

  // CTB geometry
  logic [6:0]      size;
  logic [4:0]      groups;
  logic [3:0]      chroma_groups;
  logic [X_W-1:0]  x0;
  logic [Y_W-1:0]  y0;
  logic            first_col;
  logic            first_row;
  logic            last_col;
  logic            last_row;

  assign size          = 7'd1 << i_ctx.pic.log2_ctb;
  assign groups        = 5'(size >> 2);
  assign chroma_groups = 4'(size >> 3);
  assign x0            = X_W'(i_ctx.info.ctb_x) << i_ctx.pic.log2_ctb;
  assign y0            = Y_W'(i_ctx.info.ctb_y) << i_ctx.pic.log2_ctb;
  assign first_col     = i_ctx.info.ctb_x == '0;
  assign first_row     = i_ctx.info.ctb_y == '0;
  assign last_col      = i_ctx.info.ctb_x == i_ctx.pic.width_ctbs - 1'b1;
  assign last_row      = i_ctx.info.ctb_y == i_ctx.pic.height_ctbs - 1'b1;

  // neighbour information read at prefill
  side_t [7:0]          above_r;
  column_entry_t [7:0]  left_r;

  // neighbour memory ports
  luma_word_t [3:0]    row_luma_rd_data;
  chroma_word_t [3:0]  row_chroma_rd_data;
  luma_word_t [3:0]    col_luma_rd_data;
  chroma_word_t [3:0]  col_chroma_rd_data;
  side_t               above_rd_data;
  column_entry_t       column_rd_data;
  logic                above_wr_en;
  side_t               above_wr_data;
  logic                column_wr_en;
  column_entry_t       column_wr_data;

  // counters

  logic [5:0] step_r;
  logic [2:0] luma_line_r;
  logic [4:0] luma_pos_r;
  logic       luma_done_r;
  logic [1:0] chroma_line_r;
  logic [3:0] chroma_pos_r;
  logic       chroma_done_r;
  logic [3:0] inflight_r;

  logic [4:0] luma_pos_last;
  logic [2:0] luma_line_last;
  logic [3:0] chroma_pos_last;
  logic [1:0] chroma_line_last;
  logic       luma_issue;
  logic       chroma_issue;
  logic       luma_defer;
  logic [5:0] step_last;

  always_comb begin
    if (state_r == E_VPASS) begin
      luma_pos_last    = groups - 5'd1;
      luma_line_last   = 3'(chroma_groups - 4'd1);
      chroma_pos_last  = chroma_groups - 4'd1;
      chroma_line_last = 2'((chroma_groups >> 1) - 4'd1);
    end else begin
      luma_pos_last    = groups;
      luma_line_last   = 3'(chroma_groups - 4'd1);
      chroma_pos_last  = chroma_groups;
      chroma_line_last = 2'((chroma_groups >> 1) - 4'd1);
    end
  end

  assign step_last    = 6'(groups) + 6'd1;
  assign luma_issue   = (state_r == E_VPASS || state_r == E_HPASS) && !luma_done_r && !luma_defer;
  assign chroma_issue = (state_r == E_VPASS || state_r == E_HPASS) && !chroma_done_r;
  // the CTB's last 4 columns wait for the next CTB's left edge; their parameters go to the column memory
  assign luma_defer   = state_r == E_HPASS && !luma_done_r && luma_pos_r == groups && !last_col;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      E_IDLE:      if (i_start) state_nxt = E_PREFILL;
      E_PREFILL:   if (step_r == step_last) state_nxt = E_VPASS;
      E_VPASS:     if (luma_done_r && chroma_done_r) state_nxt = E_VDRAIN;
      E_VDRAIN:    if (inflight_r == '0) state_nxt = E_HPASS;
      E_HPASS:     if (luma_done_r && chroma_done_r) state_nxt = E_HDRAIN;
      E_HDRAIN:    if (inflight_r == '0) state_nxt = E_WRITEBACK;
      E_WRITEBACK: if (step_r == step_last) state_nxt = E_IDLE;
      default:     state_nxt = E_IDLE;
    endcase
  end

  logic luma_written;
  logic chroma_written;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= E_IDLE;
      step_r        <= '0;
      luma_line_r   <= '0;
      luma_pos_r    <= '0;
      luma_done_r   <= 1'b0;
      chroma_line_r <= '0;
      chroma_pos_r  <= '0;
      chroma_done_r <= 1'b0;
      inflight_r    <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r != state_nxt) begin
        step_r        <= '0;
        luma_line_r   <= '0;
        luma_pos_r    <= '0;
        luma_done_r   <= 1'b0;
        chroma_line_r <= '0;
        chroma_pos_r  <= '0;
        chroma_done_r <= 1'b0;
      end else begin
        step_r <= step_r + 6'd1;
        if (luma_issue || luma_defer) begin
          if (luma_pos_r == luma_pos_last) begin
            luma_pos_r <= '0;
            if (luma_line_r == luma_line_last) begin
              luma_done_r <= 1'b1;
            end else begin
              luma_line_r <= luma_line_r + 3'd1;
            end
          end else begin
            luma_pos_r <= luma_pos_r + 5'd1;
          end
        end
        if (chroma_issue) begin
          if (chroma_pos_r == chroma_pos_last) begin
            chroma_pos_r <= '0;
            if (chroma_line_r == chroma_line_last) begin
              chroma_done_r <= 1'b1;
            end else begin
              chroma_line_r <= chroma_line_r + 2'd1;
            end
          end else begin
            chroma_pos_r <= chroma_pos_r + 4'd1;
          end
        end
      end
      inflight_r <= inflight_r + 4'(luma_issue) + 4'(chroma_issue) - 4'(luma_written) - 4'(chroma_written);
    end
  end

  // luma issue: the vertical pass walks the CTB's 4-row segments down one edge column, the horizontal
  // pass the 4-column groups along one edge row, from the left neighbour's last group (0) to the CTB's
  // last group (groups)

  logic [2:0]  luma_column;
  logic [3:0]  luma_segment;
  seg_param_t  luma_param;
  seg_param_t  deferred_param;
  logic [6:0]  luma_row0;
  logic [4:0]  luma_word0;
  logic        luma_vertical;

  assign luma_vertical = state_r == E_VPASS;
  assign luma_column   = luma_line_r;
  assign luma_segment  = 4'(luma_pos_r);

  always_comb begin
    deferred_param = left_r[luma_line_r].deferred;
    if (first_col) begin
      deferred_param.bs = 2'd0;
    end
    if (luma_vertical) begin
      luma_param = vertical_param(luma_column, luma_segment, i_map, i_ctx, left_r, y0);
      luma_row0  = 7'd4 + 7'({luma_segment, 2'b00});
      luma_word0 = {1'b0, luma_column, 1'b0};
    end else if (luma_pos_r == '0) begin
      luma_param = deferred_param;
      luma_row0  = 7'({luma_line_r, 3'b000});
      luma_word0 = '0;
    end else begin
      luma_param = horizontal_param(luma_line_r, 4'(luma_pos_r - 5'd1), i_map, i_ctx, above_r, x0);
      luma_row0  = 7'({luma_line_r, 3'b000});
      luma_word0 = luma_pos_r;
    end
  end

  // chroma issue: the luma parameters of the first luma segment under each chroma segment
  logic [1:0]  chroma_edge;
  // chroma filtering has no beta, so the beta offset of these parameters is unused
  /* verilator lint_off UNUSEDSIGNAL */
  seg_param_t  chroma_param;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [5:0]  chroma_row0;
  logic [3:0]  chroma_word0;
  logic [3:0]  chroma_enable;

  assign chroma_edge = chroma_line_r;

  always_comb begin
    chroma_enable = 4'b1111;
    if (luma_vertical) begin
      chroma_param = vertical_param({chroma_edge, 1'b0}, {chroma_pos_r[2:0], 1'b0}, i_map, i_ctx, left_r, y0);
      chroma_row0  = 6'd4 + 6'({chroma_pos_r[2:0], 2'b00});
      chroma_word0 = {1'b0, chroma_edge, 1'b0};
    end else begin
      chroma_row0  = 6'({chroma_edge, 3'b010});
      chroma_word0 = chroma_pos_r;
      if (chroma_pos_r == '0) begin
        chroma_param    = left_r[{chroma_edge, 1'b0}].deferred;
        chroma_enable   = 4'b1100;
        if (first_col) begin
          chroma_param.bs = 2'd0;
        end
      end else begin
        chroma_param = horizontal_param({chroma_edge, 1'b0}, {chroma_pos_r[2:0] - 3'd1, 1'b0}, i_map, i_ctx,
                                        above_r, x0);
        if (chroma_pos_r == chroma_groups && !last_col) begin
          chroma_enable = 4'b0011;
        end
      end
    end
  end

  // prefill: rows above from the row buffers, columns on the left from the column buffers; the chroma
  // column reads take odd steps so that their bank writes miss the chroma row writes

  logic [5:0]  prefill_step;
  logic        prefill_row_luma;
  logic        prefill_row_chroma;
  logic        prefill_col_luma;
  logic        prefill_col_chroma;
  logic        prefill_side;
  logic [4:0]  chroma_col_group;

  assign prefill_step       = step_r;
  assign chroma_col_group   = 5'(prefill_step >> 1);
  assign prefill_row_luma   = state_r == E_PREFILL && !first_row && prefill_step <= 6'(groups)
                              && !(first_col && prefill_step == '0)
                              && 14'(x0) + 14'({prefill_step, 2'b00}) < 14'(i_ctx.pic.width) + 14'd4;
  assign prefill_row_chroma = state_r == E_PREFILL && !first_row && prefill_step <= 6'(chroma_groups)
                              && !(first_col && prefill_step == '0)
                              && 14'(x0) + 14'({prefill_step, 3'b000}) < 14'(i_ctx.pic.width) + 14'd8;
  assign prefill_col_luma   = state_r == E_PREFILL && !first_col && prefill_step < 6'(groups);
  assign prefill_col_chroma = state_r == E_PREFILL && !first_col && prefill_step[0]
                              && chroma_col_group < 5'(chroma_groups);
  assign prefill_side       = state_r == E_PREFILL && prefill_step < 6'(chroma_groups);

  // write-back: the CTB's bottom rows to the row buffers, its right columns to the column buffers

  logic        wb_row_luma;
  logic        wb_row_chroma;
  logic        wb_col_luma;
  logic        wb_col_chroma;
  logic [4:0]  wb_row_words;

  assign wb_row_words  = last_col ? groups + 5'd1 : groups;
  assign wb_row_luma   = state_r == E_WRITEBACK && !last_row && 5'(step_r) < wb_row_words
                         && !(first_col && step_r == '0)
                         && 14'(x0) + 14'({step_r, 2'b00}) < 14'(i_ctx.pic.width) + 14'd4;
  assign wb_row_chroma = state_r == E_WRITEBACK && !last_row && step_r <= 6'(chroma_groups)
                         && (6'(step_r) < 6'(chroma_groups) || last_col || i_ctx.tile_right)
                         && !(first_col && step_r == '0)
                         && 14'(x0) + 14'({step_r, 3'b000}) < 14'(i_ctx.pic.width) + 14'd8;
  assign wb_col_luma   = state_r == E_WRITEBACK && !last_col && step_r < 6'(groups);
  assign wb_col_chroma = state_r == E_WRITEBACK && !last_col && step_r[0]
                         && 5'(step_r >> 1) < 5'(chroma_groups);

  // bank reads

  always_comb begin
    logic [6:0] row;
    logic [4:0] word;
    logic [5:0] chroma_row;
    logic [3:0] chroma_word;
    row         = '0;
    word        = '0;
    chroma_row  = '0;
    chroma_word = '0;
    o_luma_rd_en     = '0;
    o_luma_rd_addr   = '0;
    o_chroma_rd_en   = '0;
    o_chroma_rd_addr = '0;
    if (luma_issue) begin
      for (int bank = 0; bank < 8; bank++) begin
        if (luma_vertical) begin
          // four rows of two words: the word's parity picks the half of the banks
          word = luma_word0 + 5'(bank >= 4 ? (luma_row0[2] ? 0 : 1) : (luma_row0[2] ? 1 : 0));
          row  = {luma_row0[6:2], 2'(bank)};
        end else begin
          word = luma_word0;
          row  = {luma_row0[6:3], 3'(3'(bank) - {luma_word0[0], 2'b00})};
        end
        o_luma_rd_en[bank]   = 1'b1;
        o_luma_rd_addr[bank] = luma_addr(row, word);
      end
    end else if (wb_row_luma || wb_col_luma) begin
      for (int bank = 0; bank < 8; bank++) begin
        if (wb_row_luma && (bank >= 4) == step_r[0]) begin
          row  = 7'(size) + 7'(bank & 3);
          word = 5'(step_r);
        end else begin
          row  = 7'd4 + 7'({step_r[3:0], 2'b00}) + 7'(bank & 3);
          word = groups;
        end
        o_luma_rd_en[bank]   = (wb_row_luma && (bank >= 4) == step_r[0]) || (wb_col_luma && (bank >= 4) != step_r[0]);
        o_luma_rd_addr[bank] = luma_addr(row, word);
      end
    end
    if (chroma_issue) begin
      for (int bank = 0; bank < 8; bank++) begin
        chroma_row  = chroma_row0 + 6'(bank >> 1);
        if (luma_vertical) begin
          chroma_word = chroma_word0 + 4'(bank & 1);
        end else begin
          chroma_word = chroma_word0;
        end
        // rows 8k+2 .. 8k+5 start at bank pair 2 in the horizontal pass
        if (!luma_vertical) begin
          chroma_row = chroma_row0 + 6'(2'(2'(bank >> 1) - 2'd2));
        end
        o_chroma_rd_en[bank]   = luma_vertical || (bank & 1) == int'(chroma_word0[0]);
        o_chroma_rd_addr[bank] = chroma_addr(chroma_row, chroma_word);
      end
    end else if (wb_row_chroma || wb_col_chroma) begin
      for (int bank = 0; bank < 8; bank++) begin
        if (wb_row_chroma && (bank & 1) == int'(step_r[0])) begin
          chroma_row  = 6'(size >> 1) + 6'(bank >> 1);
          chroma_word = 4'(step_r);
          o_chroma_rd_en[bank] = 1'b1;
        end else begin
          chroma_row  = 6'd4 + 6'({step_r[4:1], 2'b00}) + 6'(bank >> 1);
          chroma_word = chroma_groups;
          o_chroma_rd_en[bank] = wb_col_chroma && (bank & 1) == 0;
        end
        o_chroma_rd_addr[bank] = chroma_addr(chroma_row, chroma_word);
      end
    end
  end

  // read stage: bank data into filter lines

  logic               luma_rd_valid_r;
  logic               luma_rd_vertical_r;
  logic [6:0]         luma_rd_row0_r;
  logic [4:0]         luma_rd_word0_r;
  seg_param_t         luma_rd_param_r;
  logic               chroma_rd_valid_r;
  logic               chroma_rd_vertical_r;
  logic [5:0]         chroma_rd_row0_r;
  logic [3:0]         chroma_rd_word0_r;
  logic [1:0]         chroma_rd_bs_r;
  logic signed [6:0]  chroma_rd_qp_avg_r;
  logic signed [3:0]  chroma_rd_tc_off_r;
  logic               chroma_rd_keep_p_r;
  logic               chroma_rd_keep_q_r;
  logic [3:0]         chroma_rd_enable_r;
  logic               wb_row_luma_r;
  logic               wb_col_luma_r;
  logic               wb_row_chroma_r;
  logic               wb_col_chroma_r;
  logic [5:0]         wb_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      luma_rd_valid_r   <= 1'b0;
      chroma_rd_valid_r <= 1'b0;
      wb_row_luma_r     <= 1'b0;
      wb_col_luma_r     <= 1'b0;
      wb_row_chroma_r   <= 1'b0;
      wb_col_chroma_r   <= 1'b0;
    end else begin
      luma_rd_valid_r   <= luma_issue;
      chroma_rd_valid_r <= chroma_issue;
      wb_row_luma_r     <= wb_row_luma;
      wb_col_luma_r     <= wb_col_luma;
      wb_row_chroma_r   <= wb_row_chroma;
      wb_col_chroma_r   <= wb_col_chroma;
    end
  end

  always_ff @(posedge i_clk) begin
    luma_rd_vertical_r   <= luma_vertical;
    luma_rd_row0_r       <= luma_row0;
    luma_rd_word0_r      <= luma_word0;
    luma_rd_param_r      <= luma_param;
    chroma_rd_vertical_r <= luma_vertical;
    chroma_rd_row0_r     <= chroma_row0;
    chroma_rd_word0_r    <= chroma_word0;
    chroma_rd_bs_r       <= chroma_param.bs;
    chroma_rd_qp_avg_r   <= chroma_param.qp_avg;
    chroma_rd_tc_off_r   <= chroma_param.tc_offset_div2;
    chroma_rd_keep_p_r   <= chroma_param.keep_p;
    chroma_rd_keep_q_r   <= chroma_param.keep_q;
    chroma_rd_enable_r   <= chroma_enable;
    wb_step_r            <= step_r;
  end

  sample_t [3:0][7:0] luma_lines;
  sample_t [3:0][7:0] chroma_lines;
  logic [3:0][1:0][1:0][2*SAMPLE_W-1:0] chroma_kept;

  always_comb begin
    chroma_word_t kept_left;
    chroma_word_t kept_right;
    kept_left  = '0;
    kept_right = '0;
    for (int line = 0; line < 4; line++) begin
      for (int position = 0; position < 8; position++) begin
        luma_word_t word;
        if (luma_rd_vertical_r) begin
          word = luma_pick(i_luma_rd_data, 3'(luma_rd_row0_r + 7'(line)), 1'(luma_rd_word0_r + 5'(position >> 2)));
          luma_lines[line][position] = word[SAMPLE_W * (position & 3) +: SAMPLE_W];
        end else begin
          word = luma_pick(i_luma_rd_data, 3'(luma_rd_row0_r + 7'(position)), 1'(luma_rd_word0_r));
          luma_lines[line][position] = word[SAMPLE_W * line +: SAMPLE_W];
        end
      end
    end
    for (int line = 0; line < 4; line++) begin
      for (int comp = 0; comp < 2; comp++) begin
        for (int position = 0; position < 4; position++) begin
          chroma_word_t word;
          if (chroma_rd_vertical_r) begin
            word = chroma_pick(i_chroma_rd_data, 2'(chroma_rd_row0_r + 6'(line)), 1'(chroma_rd_word0_r + 4'(position >> 1)));
            chroma_lines[line][4 * comp + position] = word[4 * SAMPLE_W * comp + SAMPLE_W * (2 + position) % (4 * SAMPLE_W) +: SAMPLE_W];
          end else begin
            word = chroma_pick(i_chroma_rd_data, 2'(chroma_rd_row0_r + 6'(position)), 1'(chroma_rd_word0_r));
            chroma_lines[line][4 * comp + position] = word[4 * SAMPLE_W * comp + SAMPLE_W * line +: SAMPLE_W];
          end
        end
        // the two samples of each word that the vertical chroma edge leaves alone
        kept_left  = chroma_pick(i_chroma_rd_data, 2'(chroma_rd_row0_r + 6'(line)), chroma_rd_word0_r[0]);
        kept_right = chroma_pick(i_chroma_rd_data, 2'(chroma_rd_row0_r + 6'(line)), !chroma_rd_word0_r[0]);
        chroma_kept[line][comp][0] = kept_left[4 * SAMPLE_W * comp +: 2 * SAMPLE_W];
        chroma_kept[line][comp][1] = kept_right[4 * SAMPLE_W * comp + 2 * SAMPLE_W +: 2 * SAMPLE_W];
      end
    end
  end

  // filters

  logic                     luma_out_valid;
  sample_t [3:0][7:0]       luma_out_line;
  logic [LUMA_INFO_W-1:0]   luma_out_info;
  logic                     chroma_out_valid;
  sample_t [3:0][7:0]       chroma_out_line;
  logic [CHROMA_INFO_W-1:0] chroma_out_info;

  nv_dbf_luma_filter #(
    .INFO_W(LUMA_INFO_W)
  ) u_luma_filter (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(luma_rd_valid_r),
    .i_line(luma_lines),
    .i_param(luma_rd_param_r),
    .i_bit_depth(i_ctx.pic.bit_depth_luma),
    .i_tag({luma_rd_vertical_r, luma_rd_row0_r, luma_rd_word0_r}),
    .o_valid(luma_out_valid),
    .o_line(luma_out_line),
    .o_tag(luma_out_info)
  );

  nv_dbf_chroma_filter #(
    .INFO_W(CHROMA_INFO_W)
  ) u_chroma_filter (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(chroma_rd_valid_r),
    .i_line(chroma_lines),
    .i_line_enable(chroma_rd_enable_r),
    .i_bs(chroma_rd_bs_r),
    .i_qp_avg(chroma_rd_qp_avg_r),
    .i_tc_offset_div2(chroma_rd_tc_off_r),
    .i_keep_p(chroma_rd_keep_p_r),
    .i_keep_q(chroma_rd_keep_q_r),
    .i_cb_qp_offset(i_ctx.pic.cb_qp_offset),
    .i_cr_qp_offset(i_ctx.pic.cr_qp_offset),
    .i_bit_depth(i_ctx.pic.bit_depth_chroma),
    .i_tag({chroma_rd_vertical_r, chroma_rd_row0_r, chroma_rd_word0_r, chroma_kept}),
    .o_valid(chroma_out_valid),
    .o_line(chroma_out_line),
    .o_tag(chroma_out_info)
  );

  assign luma_written   = luma_out_valid;
  assign chroma_written = chroma_out_valid;

  // bank writes: filter results, and at prefill the neighbour rows and columns

  logic [4:0]  prefill_step_r;
  logic        prefill_row_luma_r;
  logic        prefill_row_chroma_r;
  logic        prefill_col_luma_r;
  logic        prefill_col_chroma_r;
  logic        prefill_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefill_row_luma_r   <= 1'b0;
      prefill_row_chroma_r <= 1'b0;
      prefill_col_luma_r   <= 1'b0;
      prefill_col_chroma_r <= 1'b0;
      prefill_side_r       <= 1'b0;
    end else begin
      prefill_row_luma_r   <= prefill_row_luma;
      prefill_row_chroma_r <= prefill_row_chroma;
      prefill_col_luma_r   <= prefill_col_luma;
      prefill_col_chroma_r <= prefill_col_chroma;
      prefill_side_r       <= prefill_side;
    end
  end

  always_ff @(posedge i_clk) begin
    prefill_step_r <= prefill_step[4:0];
  end

  nv_dbf_bank_write #(
    .LUMA_INFO_W(LUMA_INFO_W),
    .CHROMA_INFO_W(CHROMA_INFO_W)
  ) u_bank_write (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_luma_valid(luma_out_valid),
    .i_luma_line(luma_out_line),
    .i_luma_info(luma_out_info),
    .i_chroma_valid(chroma_out_valid),
    .i_chroma_line(chroma_out_line),
    .i_chroma_info(chroma_out_info),
    .i_prefill_step(prefill_step_r),
    .i_prefill_row_luma(prefill_row_luma_r),
    .i_prefill_col_luma(prefill_col_luma_r),
    .i_prefill_row_chroma(prefill_row_chroma_r),
    .i_prefill_col_chroma(prefill_col_chroma_r),
    .i_row_luma(row_luma_rd_data),
    .i_col_luma(col_luma_rd_data),
    .i_row_chroma(row_chroma_rd_data),
    .i_col_chroma(col_chroma_rd_data),
    .o_luma_wr_en(o_luma_wr_en),
    .o_luma_wr_addr(o_luma_wr_addr),
    .o_luma_wr_data(o_luma_wr_data),
    .o_chroma_wr_en(o_chroma_wr_en),
    .o_chroma_wr_addr(o_chroma_wr_addr),
    .o_chroma_wr_data(o_chroma_wr_data)
  );

  // neighbour memories

  // the CTB's bottom blocks for the CTB below, written during the vertical pass
  logic [2:0] bottom_block;
  logic [2:0] bottom_line;

  assign bottom_block = step_r[2:0];
  assign bottom_line  = 3'(chroma_groups - 4'd1);

  always_comb begin
    above_wr_en             = state_r == E_VPASS && !last_row && step_r < 6'(chroma_groups);
    above_wr_data.qp        = i_map.qp[{bottom_line, bottom_block}];
    above_wr_data.intra     = i_map.intra[{bottom_line, bottom_block}];
    above_wr_data.keep      = i_map.keep[{bottom_line, bottom_block}];
    above_wr_data.concealed = i_ctx.info.concealed;
    above_wr_data.cbf[0]    = i_map.cbf[{bottom_line, 1'b1, bottom_block, 1'b0}];
    above_wr_data.cbf[1]    = i_map.cbf[{bottom_line, 1'b1, bottom_block, 1'b1}];
  end

  // the CTB's right blocks and deferred segments for the CTB on the right, written in the horizontal pass
  logic [2:0] right_block;

  assign right_block = 3'(chroma_groups - 4'd1);

  always_comb begin
    column_wr_en                  = luma_defer;
    column_wr_data.side.qp        = i_map.qp[{luma_line_r, right_block}];
    column_wr_data.side.intra     = i_map.intra[{luma_line_r, right_block}];
    column_wr_data.side.keep      = i_map.keep[{luma_line_r, right_block}];
    column_wr_data.side.concealed = i_ctx.info.concealed;
    column_wr_data.side.cbf[0]    = i_map.cbf[{luma_line_r, 1'b0, right_block, 1'b1}];
    column_wr_data.side.cbf[1]    = i_map.cbf[{luma_line_r, 1'b1, right_block, 1'b1}];
    column_wr_data.deferred       = horizontal_param(luma_line_r, 4'(groups - 5'd1), i_map, i_ctx, above_r, x0);
  end

  nv_dbf_neighbours #(
    .MAX_PIC_WIDTH(MAX_PIC_WIDTH),
    .MAX_PIC_HEIGHT(MAX_PIC_HEIGHT)
  ) u_neighbours (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_x0(x0),
    .i_y0(y0),
    .i_ctb_x(i_ctx.info.ctb_x),
    .i_size(size),
    .i_groups_odd(groups[0]),
    .i_chroma_groups(chroma_groups),
    .i_tile_right(i_ctx.tile_right),
    .i_step(step_r),
    .i_prefill_row_luma(prefill_row_luma),
    .i_prefill_row_chroma(prefill_row_chroma),
    .i_prefill_col_luma(prefill_col_luma),
    .i_prefill_col_chroma(prefill_col_chroma),
    .i_above_rd_en(prefill_side && !first_row),
    .i_column_rd_en(prefill_side && !first_col),
    .o_row_luma(row_luma_rd_data),
    .o_row_chroma(row_chroma_rd_data),
    .o_col_luma(col_luma_rd_data),
    .o_col_chroma(col_chroma_rd_data),
    .o_above(above_rd_data),
    .o_column(column_rd_data),
    .i_wb_step(wb_step_r),
    .i_wb_row_luma(wb_row_luma_r),
    .i_wb_col_luma(wb_col_luma_r),
    .i_wb_row_chroma(wb_row_chroma_r),
    .i_wb_col_chroma(wb_col_chroma_r),
    .i_luma_rd_data(i_luma_rd_data),
    .i_chroma_rd_data(i_chroma_rd_data),
    .i_above_wr_en(above_wr_en),
    .i_above_wr_block(bottom_block),
    .i_above_wr_data(above_wr_data),
    .i_column_wr_en(column_wr_en),
    .i_column_wr_line(luma_line_r),
    .i_column_wr_data(column_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (prefill_side_r) begin
      above_r[prefill_step_r[2:0]] <= above_rd_data;
      left_r[prefill_step_r[2:0]]  <= column_rd_data;
    end
  end

  assign o_busy = state_r != E_IDLE;
  assign o_done = state_r == E_WRITEBACK && step_r == step_last;

`ifndef SYNTHESIS
  property p_no_start_when_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == E_IDLE;
  endproperty
  assert property (p_no_start_when_busy);

  property p_inflight_bound;
    @(posedge i_clk) disable iff (!i_rst_n) inflight_r <= 4'd10;
  endproperty
  assert property (p_inflight_bound);

  property p_supported_ctb;
    @(posedge i_clk) disable iff (!i_rst_n) state_r != E_IDLE |-> i_ctx.pic.log2_ctb inside {3'd4, 3'd5, 3'd6};
  endproperty
  assert property (p_supported_ctb);
`endif

endmodule
