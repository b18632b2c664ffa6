module nv_hdr_conv
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  // tile boundaries of a picture
  input  logic                                    i_tiles_start,
  input  logic [CTB_X_W-1:0]                      i_width_ctbs,
  input  logic [CTB_Y_W-1:0]                      i_height_ctbs,
  input  logic                                    i_tiles_enabled,
  input  logic                                    i_uniform,
  input  logic [4:0]                              i_cols_minus1,
  input  logic [4:0]                              i_rows_minus1,
  input  logic [MAX_TILE_COLS-1:0][7:0]           i_col_width_minus1,
  input  logic [MAX_TILE_ROWS-1:0][7:0]           i_row_height_minus1,
  output logic                                    o_tiles_ok,
  output logic [MAX_TILE_COLS-1:0][CTB_X_W-1:0]   o_col_start,
  output logic [MAX_TILE_ROWS-1:0][CTB_Y_W-1:0]   o_row_start,
  // raster to tile scan
  input  logic                                    i_conv_start,
  input  ctb_addr_t                               i_addr_rs,
  output ctb_addr_t                               o_addr_ts,
  output logic                                    o_busy,
  output logic                                    o_done
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_COL,
    C_ROW,
    C_DIV,
    C_FIND,
    C_SUM
  } conv_state_e;

  localparam int unsigned BD_W = CTB_X_W > CTB_Y_W ? CTB_X_W : CTB_Y_W;

  conv_state_e                        state_r;
  conv_state_e                        state_nxt;
  localparam int unsigned BD_N = 32;

  // boundary tables padded to the index range, entries past the last tile hold the picture size
  logic [BD_N-1:0][BD_W-1:0]          col_bd_r;
  logic [BD_N-1:0][BD_W-1:0]          col_bd_nxt;
  logic [BD_N-1:0][BD_W-1:0]          row_bd_r;
  logic [BD_N-1:0][BD_W-1:0]          row_bd_nxt;
  logic [BD_N-1:0][7:0]               col_width_minus1;
  logic [BD_N-1:0][7:0]               row_height_minus1;
  logic [CTB_X_W-1:0]                 width_r;
  logic [CTB_X_W-1:0]                 width_nxt;
  logic [CTB_Y_W-1:0]                 height_r;
  logic [CTB_Y_W-1:0]                 height_nxt;
  logic [4:0]                         count_r;
  logic [4:0]                         count_nxt;
  logic                               uniform_r;
  logic                               uniform_nxt;
  logic [4:0]                         index_r;
  logic [4:0]                         index_nxt;
  logic                               ok_r;
  logic                               ok_nxt;
  logic                               done_r;
  logic                               done_nxt;
  logic                               tiles_pending_r;
  logic                               tiles_pending_nxt;
  logic [15:0]                        acc_r;
  logic [15:0]                        acc_nxt;
  // shift-and-subtract divider
  logic [15:0]                        div_num_r;
  logic [15:0]                        div_num_nxt;
  logic [BD_W-1:0]                    div_den_r;
  logic [BD_W-1:0]                    div_den_nxt;
  logic [BD_W:0]                      div_rem_r;
  logic [BD_W:0]                      div_rem_nxt;
  logic [15:0]                        div_quot_r;
  logic [15:0]                        div_quot_nxt;
  logic [4:0]                         div_step_r;
  logic [4:0]                         div_step_nxt;
  logic                               div_run_r;
  logic                               div_run_nxt;
  // address conversion
  logic [CTB_X_W-1:0]                 ctb_x_r;
  logic [CTB_X_W-1:0]                 ctb_x_nxt;
  logic [CTB_Y_W-1:0]                 ctb_y_r;
  logic [CTB_Y_W-1:0]                 ctb_y_nxt;
  logic [15:0]                        part_a_r;
  logic [15:0]                        part_a_nxt;
  logic [15:0]                        part_b_r;
  logic [15:0]                        part_b_nxt;
  logic [15:0]                        part_c_r;
  logic [15:0]                        part_c_nxt;
  logic [CTB_X_W-1:0]                 part_d_r;
  logic [CTB_X_W-1:0]                 part_d_nxt;
  ctb_addr_t                          addr_ts_r;
  ctb_addr_t                          addr_ts_nxt;

  logic [BD_W:0]                      div_trial;
  logic [4:0]                         tile_x;
  logic [4:0]                         tile_y;
  logic [BD_W-1:0]                    next_bd;

  assign div_trial = {div_rem_r[BD_W-1:0], div_num_r[15]};

  always_comb begin
    col_width_minus1  = '0;
    row_height_minus1 = '0;
    for (int i = 0; i < MAX_TILE_COLS; i++) begin
      col_width_minus1[i] = i_col_width_minus1[i];
    end
    for (int i = 0; i < MAX_TILE_ROWS; i++) begin
      row_height_minus1[i] = i_row_height_minus1[i];
    end
  end

  always_comb begin
    tile_x = '0;
    tile_y = '0;
    for (int i = 1; i < MAX_TILE_COLS; i++) begin
      if (col_bd_r[i] <= BD_W'(ctb_x_r)) begin
        tile_x = 5'(i);
      end
    end
    for (int i = 1; i < MAX_TILE_ROWS; i++) begin
      if (row_bd_r[i] <= BD_W'(ctb_y_r)) begin
        tile_y = 5'(i);
      end
    end
  end

  always_comb begin
    state_nxt         = state_r;
    col_bd_nxt        = col_bd_r;
    row_bd_nxt        = row_bd_r;
    width_nxt         = width_r;
    height_nxt        = height_r;
    count_nxt         = count_r;
    uniform_nxt       = uniform_r;
    index_nxt         = index_r;
    ok_nxt            = ok_r;
    done_nxt          = 1'b0;
    tiles_pending_nxt = tiles_pending_r;
    acc_nxt           = acc_r;
    div_num_nxt       = div_num_r;
    div_den_nxt       = div_den_r;
    div_rem_nxt       = div_rem_r;
    div_quot_nxt      = div_quot_r;
    div_step_nxt      = div_step_r;
    div_run_nxt       = div_run_r;
    ctb_x_nxt         = ctb_x_r;
    ctb_y_nxt         = ctb_y_r;
    part_a_nxt        = part_a_r;
    part_b_nxt        = part_b_r;
    part_c_nxt        = part_c_r;
    part_d_nxt        = part_d_r;
    addr_ts_nxt       = addr_ts_r;
    next_bd           = '0;

    // divider step
    if (div_run_r) begin
      div_num_nxt = {div_num_r[14:0], 1'b0};
      if (div_trial >= {1'b0, div_den_r}) begin
        div_rem_nxt  = div_trial - {1'b0, div_den_r};
        div_quot_nxt = {div_quot_r[14:0], 1'b1};
      end else begin
        div_rem_nxt  = div_trial;
        div_quot_nxt = {div_quot_r[14:0], 1'b0};
      end
      div_step_nxt = div_step_r - 5'd1;
      if (div_step_r == 5'd1) begin
        div_run_nxt = 1'b0;
      end
    end

    case (state_r)
      C_IDLE: begin
        if (i_tiles_start) begin
          width_nxt      = i_width_ctbs;
          height_nxt     = i_height_ctbs;
          uniform_nxt    = i_uniform;
          ok_nxt         = 1'b1;
          for (int i = 0; i < BD_N; i++) begin
            col_bd_nxt[i] = BD_W'(i_width_ctbs);
            row_bd_nxt[i] = BD_W'(i_height_ctbs);
          end
          col_bd_nxt[0] = '0;
          row_bd_nxt[0] = '0;
          if (i_tiles_enabled) begin
            count_nxt         = i_cols_minus1 + 5'd1;
            index_nxt         = 5'd1;
            acc_nxt           = 16'(i_width_ctbs);
            tiles_pending_nxt = 1'b0;
            state_nxt         = C_COL;
            if (CTB_X_W'(i_cols_minus1) >= i_width_ctbs || CTB_Y_W'(i_rows_minus1) >= i_height_ctbs) begin
              ok_nxt = 1'b0;
            end
          end else begin
            done_nxt = 1'b1;
          end
        end else if (i_conv_start) begin
          div_num_nxt  = i_addr_rs;
          div_den_nxt  = BD_W'(width_r);
          div_rem_nxt  = '0;
          div_quot_nxt = '0;
          div_step_nxt = 5'd16;
          div_run_nxt  = 1'b1;
          state_nxt    = C_DIV;
        end
      end

      // column boundaries, one per divide or per cycle
      C_COL, C_ROW: begin
        if (index_r >= count_r) begin
          if (state_r == C_COL) begin
            count_nxt = i_rows_minus1 + 5'd1;
            index_nxt = 5'd1;
            acc_nxt   = 16'(height_r);
            state_nxt = C_ROW;
          end else begin
            done_nxt  = 1'b1;
            state_nxt = C_IDLE;
          end
        end else if (uniform_r) begin
          if (!tiles_pending_r) begin
            div_num_nxt       = acc_r;
            div_den_nxt       = BD_W'(count_r);
            div_rem_nxt       = '0;
            div_quot_nxt      = '0;
            div_step_nxt      = 5'd16;
            div_run_nxt       = 1'b1;
            tiles_pending_nxt = 1'b1;
          end else if (!div_run_r) begin
            if (state_r == C_COL) begin
              col_bd_nxt[index_r] = div_quot_r[BD_W-1:0];
              acc_nxt = acc_r + 16'(width_r);
            end else begin
              row_bd_nxt[index_r] = div_quot_r[BD_W-1:0];
              acc_nxt = acc_r + 16'(height_r);
            end
            tiles_pending_nxt = 1'b0;
            index_nxt         = index_r + 5'd1;
          end
        end else begin
          if (state_r == C_COL) begin
            next_bd = col_bd_r[index_r - 5'd1] + {1'b0, col_width_minus1[index_r - 5'd1]} + 9'd1;
            col_bd_nxt[index_r] = next_bd;
            if (next_bd >= BD_W'(width_r)) begin
              ok_nxt = 1'b0;
            end
          end else begin
            next_bd = row_bd_r[index_r - 5'd1] + {1'b0, row_height_minus1[index_r - 5'd1]} + 9'd1;
            row_bd_nxt[index_r] = next_bd;
            if (next_bd >= BD_W'(height_r)) begin
              ok_nxt = 1'b0;
            end
          end
          index_nxt = index_r + 5'd1;
        end
      end

      C_DIV: begin
        if (!div_run_r) begin
          ctb_y_nxt = div_quot_r[CTB_Y_W-1:0];
          ctb_x_nxt = div_rem_r[CTB_X_W-1:0];
          state_nxt = C_FIND;
        end
      end

      // tile of the CTB and the three products of its address
      C_FIND: begin
        part_a_nxt = 16'(row_bd_r[tile_y]) * 16'(width_r);
        part_b_nxt = 16'(col_bd_r[tile_x]) * 16'(row_bd_r[tile_y + 5'd1] - row_bd_r[tile_y]);
        part_c_nxt = 16'(BD_W'(ctb_y_r) - row_bd_r[tile_y]) * 16'(col_bd_r[tile_x + 5'd1] - col_bd_r[tile_x]);
        part_d_nxt = CTB_X_W'(BD_W'(ctb_x_r) - col_bd_r[tile_x]);
        state_nxt  = C_SUM;
      end

      C_SUM: begin
        addr_ts_nxt = part_a_r + part_b_r + part_c_r + 16'(part_d_r);
        done_nxt    = 1'b1;
        state_nxt   = C_IDLE;
      end

      default: begin
        state_nxt = C_IDLE;
      end
    endcase
  end

  always_comb begin
    for (int i = 0; i < MAX_TILE_COLS; i++) begin
      o_col_start[i] = col_bd_r[i][CTB_X_W-1:0];
    end
    for (int i = 0; i < MAX_TILE_ROWS; i++) begin
      o_row_start[i] = row_bd_r[i][CTB_Y_W-1:0];
    end
  end

  assign o_tiles_ok = ok_r;
  assign o_addr_ts  = addr_ts_r;
  assign o_busy     = state_r != C_IDLE;
  assign o_done     = done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= C_IDLE;
      ok_r            <= 1'b0;
      done_r          <= 1'b0;
      div_run_r       <= 1'b0;
      div_step_r      <= '0;
      tiles_pending_r <= 1'b0;
      index_r         <= '0;
      count_r         <= '0;
    end else begin
      state_r         <= state_nxt;
      ok_r            <= ok_nxt;
      done_r          <= done_nxt;
      div_run_r       <= div_run_nxt;
      div_step_r      <= div_step_nxt;
      tiles_pending_r <= tiles_pending_nxt;
      index_r         <= index_nxt;
      count_r         <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    col_bd_r     <= col_bd_nxt;
    row_bd_r     <= row_bd_nxt;
    width_r      <= width_nxt;
    height_r     <= height_nxt;
    uniform_r    <= uniform_nxt;
    acc_r        <= acc_nxt;
    div_num_r    <= div_num_nxt;
    div_den_r    <= div_den_nxt;
    div_rem_r    <= div_rem_nxt;
    div_quot_r   <= div_quot_nxt;
    ctb_x_r      <= ctb_x_nxt;
    ctb_y_r      <= ctb_y_nxt;
    part_a_r     <= part_a_nxt;
    part_b_r     <= part_b_nxt;
    part_c_r     <= part_c_nxt;
    part_d_r     <= part_d_nxt;
    addr_ts_r    <= addr_ts_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) (i_tiles_start || i_conv_start) |-> state_r == C_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_widths_fit;
    @(posedge i_clk) 1'b1 |-> BD_W >= CTB_X_W && BD_W >= CTB_Y_W;
  endproperty
  assert property (p_widths_fit);

  property p_divisor_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) div_run_r |-> div_den_r != '0;
  endproperty
  assert property (p_divisor_nonzero);
`endif

endmodule
