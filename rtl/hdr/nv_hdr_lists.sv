module nv_hdr_lists
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_init,
  input  logic                     i_start,
  input  logic                     i_abort,
  /* verilator lint_off UNUSEDSIGNAL */
  input  slice_ctx_t               i_ctx,
  /* verilator lint_on UNUSEDSIGNAL */
  input  slice_type_e              i_slice_type,
  input  logic                     i_tmvp,
  input  logic [4:0]               i_num_curr,
  output slice_lists_t             o_lists,
  output logic                     o_done,
  output logic                     o_fail,
  output logic [7:0]               o_fail_detail,
  // the reader is at collocated_ref_idx, or where it would begin when inferred
  output logic                     o_col_flag,
  // field reader
  output logic                     o_rd_valid,
  output rd_kind_e                 o_rd_kind,
  output logic [5:0]               o_rd_width,
  input  logic                     i_rd_done,
  input  logic [31:0]              i_rd_value
);

  // codes as in nv_hdr_slice, whose error details they make
  typedef enum logic [6:0] {
    SH_IDLE       = 7'd0,
    SH_OVERRIDE   = 7'd21,
    SH_NUM_L0     = 7'd24,
    SH_MOD_FLAG   = 7'd25,
    SH_NUM_L1     = 7'd26,
    SH_MVD_ZERO   = 7'd27,
    SH_CABAC_INIT = 7'd28,
    SH_MOD_ENTRY  = 7'd29,
    SH_COL_L0     = 7'd30,
    SH_COL_IDX    = 7'd33
  } lists_state_e;

  lists_state_e            state_r;
  lists_state_e            state_nxt;
  slice_lists_t            lists_r;
  slice_lists_t            lists_nxt;
  logic                    col_pending_r;
  logic [8:0]              loop_r;
  logic [8:0]              loop_nxt;
  logic                    list_sel_r;
  logic                    list_sel_nxt;

  logic                    fail;
  logic                    done;
  logic [5:0]              entry_bits;

  function automatic logic [5:0] ceil_log2(input logic [7:0] value);
    logic [5:0] result;
    result = '0;
    for (int b = 0; b < 8; b++) begin
      if (value > (8'd1 << b)) begin
        result = 6'(b + 1);
      end
    end
    return result;
  endfunction

  assign entry_bits = ceil_log2(8'(i_num_curr));

  always_comb begin
    state_nxt    = state_r;
    lists_nxt    = lists_r;
    loop_nxt     = loop_r;
    list_sel_nxt = list_sel_r;
    done         = 1'b0;
    fail         = 1'b0;
    o_rd_valid   = 1'b0;
    o_rd_kind    = RD_U;
    o_rd_width   = 6'd1;

    case (state_r)
      // defaults of every slice, I slices included
      SH_IDLE: begin
        if (i_init) begin
          lists_nxt.num_l0      = 5'(i_ctx.num_ref_l0_default_minus1) + 5'd1;
          lists_nxt.num_l1      = 5'(i_ctx.num_ref_l1_default_minus1) + 5'd1;
          lists_nxt.mod_l0      = 1'b0;
          lists_nxt.mod_l1      = 1'b0;
          lists_nxt.mvd_l1_zero = 1'b0;
          lists_nxt.cabac_init  = 1'b0;
          lists_nxt.col_l0      = 1'b1;
          lists_nxt.col_idx     = '0;
        end
        if (i_start) begin
          state_nxt = SH_OVERRIDE;
        end
      end

      SH_OVERRIDE: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          if (i_num_curr == '0) begin
            fail = 1'b1;
          end
          state_nxt = i_rd_value[0] ? SH_NUM_L0 : SH_MOD_FLAG;
          list_sel_nxt = 1'b0;
        end
      end
      SH_NUM_L0, SH_NUM_L1: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd14;
          if (state_r == SH_NUM_L0) begin
            lists_nxt.num_l0 = 5'(i_rd_value) + 5'd1;
            state_nxt        = i_slice_type == SLICE_B ? SH_NUM_L1 : SH_MOD_FLAG;
          end else begin
            lists_nxt.num_l1 = 5'(i_rd_value) + 5'd1;
            state_nxt        = SH_MOD_FLAG;
          end
          list_sel_nxt = 1'b0;
        end
      end

      // ref_pic_lists_modification( )
      SH_MOD_FLAG: begin
        loop_nxt = '0;
        if (!i_ctx.lists_modification_present || i_num_curr <= 5'd1) begin
          state_nxt = i_slice_type == SLICE_B ? SH_MVD_ZERO : SH_CABAC_INIT;
        end else begin
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            if (list_sel_r) begin
              lists_nxt.mod_l1 = i_rd_value[0];
            end else begin
              lists_nxt.mod_l0 = i_rd_value[0];
            end
            if (i_rd_value[0]) begin
              state_nxt = SH_MOD_ENTRY;
            end else if (!list_sel_r && i_slice_type == SLICE_B) begin
              list_sel_nxt = 1'b1;
            end else begin
              state_nxt = i_slice_type == SLICE_B ? SH_MVD_ZERO : SH_CABAC_INIT;
            end
          end
        end
      end
      SH_MOD_ENTRY: begin
        o_rd_valid = 1'b1;
        o_rd_width = entry_bits;
        if (i_rd_done) begin
          fail = i_rd_value >= 32'(i_num_curr);
          if (list_sel_r) begin
            lists_nxt.entry_l1[loop_r[3:0]] = i_rd_value[3:0];
          end else begin
            lists_nxt.entry_l0[loop_r[3:0]] = i_rd_value[3:0];
          end
          loop_nxt = loop_r + 9'd1;
          if (loop_r + 9'd1 == 9'(list_sel_r ? lists_r.num_l1 : lists_r.num_l0)) begin
            if (!list_sel_r && i_slice_type == SLICE_B) begin
              list_sel_nxt = 1'b1;
              state_nxt    = SH_MOD_FLAG;
            end else begin
              state_nxt = i_slice_type == SLICE_B ? SH_MVD_ZERO : SH_CABAC_INIT;
            end
          end
        end
      end

      SH_MVD_ZERO: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          lists_nxt.mvd_l1_zero = i_rd_value[0];
          state_nxt             = SH_CABAC_INIT;
        end
      end
      SH_CABAC_INIT: begin
        if (!i_ctx.cabac_init_present) begin
          done      = !i_tmvp;
          state_nxt = i_tmvp ? SH_COL_L0 : SH_IDLE;
        end else begin
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            lists_nxt.cabac_init = i_rd_value[0];
            done                 = !i_tmvp;
            state_nxt            = i_tmvp ? SH_COL_L0 : SH_IDLE;
          end
        end
      end

      // collocated picture
      SH_COL_L0: begin
        if (i_slice_type != SLICE_B) begin
          done      = lists_r.num_l0 <= 5'd1;
          state_nxt = lists_r.num_l0 > 5'd1 ? SH_COL_IDX : SH_IDLE;
        end else begin
          o_rd_valid = 1'b1;
          if (i_rd_done) begin
            lists_nxt.col_l0 = i_rd_value[0];
            done             = (i_rd_value[0] ? lists_r.num_l0 : lists_r.num_l1) <= 5'd1;
            state_nxt        = done ? SH_IDLE : SH_COL_IDX;
          end
        end
      end
      SH_COL_IDX: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail              = i_rd_value >= 32'(lists_r.col_l0 ? lists_r.num_l0 : lists_r.num_l1);
          lists_nxt.col_idx = i_rd_value[3:0];
          done              = 1'b1;
          state_nxt         = SH_IDLE;
        end
      end

      default: begin
        state_nxt = SH_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = SH_IDLE;
    end
  end

  assign o_lists       = lists_r;
  assign o_done        = done && !fail && !i_abort;
  assign o_fail        = fail && state_r != SH_IDLE;
  assign o_fail_detail = 8'd64 + 8'(state_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_pending_r <= 1'b0;
    end else begin
      col_pending_r <= state_r == SH_COL_L0 && i_slice_type == SLICE_B && i_rd_done;
    end
  end

  assign o_col_flag = state_r == SH_COL_IDX || (state_r == SH_COL_L0 && i_slice_type != SLICE_B) || col_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= SH_IDLE;
      loop_r     <= '0;
      list_sel_r <= '0;
    end else begin
      state_r    <= state_nxt;
      loop_r     <= loop_nxt;
      list_sel_r <= list_sel_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    lists_r <= lists_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SH_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_init_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_init |-> state_r == SH_IDLE;
  endproperty
  assert property (p_init_idle);

  property p_done_ends;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> state_nxt == SH_IDLE && state_r != SH_IDLE;
  endproperty
  assert property (p_done_ends);

  // the counts stay those of num_ref_idx_active_minus1 while the lists are parsed
  property p_counts_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r != SH_IDLE && state_r != SH_OVERRIDE && state_r != SH_NUM_L0 && state_r != SH_NUM_L1 |->
      lists_r.num_l0 inside {[5'd1:5'd15]} && lists_r.num_l1 inside {[5'd1:5'd15]};
  endproperty
  assert property (p_counts_in_range);
`endif

endmodule
