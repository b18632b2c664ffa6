module nv_hdr_entry
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic                i_clear,
  input  logic                i_start,
  input  logic                i_abort,
  input  logic                i_tiles_enabled,
  input  logic                i_entropy_coding_sync,
  input  logic [4:0]          i_num_tile_cols_minus1,
  input  logic [4:0]          i_num_tile_rows_minus1,
  input  logic [CTB_Y_W-1:0]  i_height_ctbs,
  output logic                o_done,
  output logic                o_fail,
  output err_class_e          o_fail_class,
  output logic [7:0]          o_fail_detail,
  // field reader
  output logic                o_rd_valid,
  output rd_kind_e            o_rd_kind,
  output logic [5:0]          o_rd_width,
  input  logic                i_rd_done,
  input  logic [31:0]         i_rd_value,
  // entry_point_offset_minus1 values, one a cycle
  output logic                o_entry_we,
  output logic [8:0]          o_entry_index,
  output logic [31:0]         o_entry,
  output logic [8:0]          o_num_entry,
  output logic [4:0]          o_offset_len
);

  typedef enum logic [1:0] {
    E_IDLE,
    E_NUM,
    E_OFFSET_LEN,
    E_ENTRY
  } entry_state_e;

  entry_state_e  state_r;
  entry_state_e  state_nxt;
  logic [8:0]    num_entry_r;
  logic [8:0]    num_entry_nxt;
  logic [4:0]    offset_len_r;
  logic [4:0]    offset_len_nxt;
  logic [8:0]    index_r;
  logic [8:0]    index_nxt;
  logic [11:0]   max_entry;
  logic [12:0]   count_r;
  logic [12:0]   count_nxt;
  logic          check_r;
  logic          check_nxt;
  logic          fail;
  err_class_e    fail_class;

  always_comb begin
    if (i_tiles_enabled && i_entropy_coding_sync) begin
      max_entry = 12'(32'(i_num_tile_cols_minus1 + 5'd1) * 32'(i_height_ctbs) - 32'd1);
    end else if (i_tiles_enabled) begin
      max_entry = 12'(32'(i_num_tile_cols_minus1 + 5'd1) * 32'(i_num_tile_rows_minus1 + 5'd1) - 32'd1);
    end else begin
      max_entry = 12'(i_height_ctbs) - 12'd1;
    end
  end

  always_comb begin
    state_nxt      = state_r;
    num_entry_nxt  = num_entry_r;
    offset_len_nxt = offset_len_r;
    index_nxt      = index_r;
    count_nxt      = count_r;
    check_nxt      = 1'b0;
    fail           = 1'b0;
    fail_class     = ERR_SYNTAX_RANGE;
    o_done         = 1'b0;
    o_entry_we     = 1'b0;
    o_rd_valid     = 1'b0;
    o_rd_kind      = RD_U;
    o_rd_width     = 6'd1;

    if (i_clear) begin
      num_entry_nxt  = '0;
      offset_len_nxt = '0;
    end

    case (state_r)
      E_IDLE: begin
        if (i_start) begin
          num_entry_nxt  = '0;
          offset_len_nxt = '0;
          state_nxt      = E_NUM;
        end
      end

      // the count is checked in the cycle after it is read, without a read, to keep the limit off the
      // reader's path
      E_NUM: begin
        if (!check_r) begin
          o_rd_valid = 1'b1;
          o_rd_kind  = RD_UE;
          if (i_rd_done) begin
            num_entry_nxt = i_rd_value[8:0];
            count_nxt     = i_rd_value[31:12] != '0 ? 13'h1000 : i_rd_value[12:0];
            index_nxt     = '0;
            check_nxt     = 1'b1;
          end
        end else begin
          // the entry-point RAM holds 512 offsets, fewer than tiles with WPP can need in the largest pictures
          if (count_r > 13'(max_entry)) begin
            fail = 1'b1;
          end else if (count_r >= 13'(MAX_ENTRY)) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          if (count_r != '0) begin
            state_nxt = E_OFFSET_LEN;
          end else begin
            o_done    = !fail;
            state_nxt = E_IDLE;
          end
        end
      end
      E_OFFSET_LEN: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail           = i_rd_value > 32'd31;
          offset_len_nxt = i_rd_value[4:0];
          state_nxt      = E_ENTRY;
        end
      end
      E_ENTRY: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'(offset_len_r) + 6'd1;
        if (i_rd_done) begin
          o_entry_we = 1'b1;
          index_nxt  = index_r + 9'd1;
          if (index_r + 9'd1 == num_entry_r) begin
            o_done    = 1'b1;
            state_nxt = E_IDLE;
          end
        end
      end

      default: begin
        state_nxt = E_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = E_IDLE;
    end
  end

  assign o_fail        = fail && state_r != E_IDLE;
  assign o_fail_class  = fail_class;
  assign o_fail_detail = 8'd60 + 8'(state_r);
  assign o_entry_index = index_r;
  assign o_entry       = i_rd_value;
  assign o_num_entry   = num_entry_r;
  assign o_offset_len  = offset_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= E_IDLE;
      check_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      check_r <= check_nxt && !fail && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    num_entry_r  <= num_entry_nxt;
    offset_len_r <= offset_len_nxt;
    index_r      <= index_nxt;
    count_r      <= count_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == E_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_index_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) o_entry_we |-> index_r < num_entry_r;
  endproperty
  assert property (p_index_in_range);
`endif

endmodule
