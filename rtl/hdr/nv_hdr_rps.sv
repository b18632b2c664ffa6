module nv_hdr_rps
  import nv_pkg::*;
(
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic            i_start,
  input  logic            i_mark_all,
  input  logic            i_idr,
  input  poc_t            i_poc,
  input  poc_t            i_lsb_mask,
  // long-term entries of the slice header
  input  logic [4:0]      i_lt_total,
  input  poc_t [15:0]     i_lt_poc,
  input  logic [15:0]     i_lt_used,
  input  logic [15:0]     i_lt_msb,
  // short-term set in use
  input  logic [4:0]      i_num_neg,
  input  logic [4:0]      i_num_pos,
  input  logic [15:0]     i_used0,
  input  logic [15:0]     i_used1,
  input  logic [15:0][15:0] i_s0,
  input  logic [15:0][15:0] i_s1,
  // one entry a cycle into the DPB, long-term entries first
  output logic            o_mark_all,
  output logic            o_valid,
  output logic [2:0]      o_kind,
  output poc_t            o_poc,
  output logic            o_lsb_only,
  output logic            o_done
);

  localparam logic [2:0] RPS_ST_BEFORE = 3'd0;
  localparam logic [2:0] RPS_ST_AFTER  = 3'd1;
  localparam logic [2:0] RPS_ST_FOLL   = 3'd2;
  localparam logic [2:0] RPS_LT_CURR   = 3'd3;
  localparam logic [2:0] RPS_LT_FOLL   = 3'd4;

  // 0: marking of an IRAP picture, 1 to 16: long-term entries, 17 to 32: S0, 33 to 48: S1
  logic        busy_r;
  logic        busy_nxt;
  logic [8:0]  loop_r;
  logic [8:0]  loop_nxt;
  logic [3:0]  index;

  assign index = loop_r <= 9'd16 ? 4'(loop_r - 9'd1) : loop_r <= 9'd32 ? 4'(loop_r - 9'd17) : 4'(loop_r - 9'd33);

  always_comb begin
    busy_nxt   = busy_r;
    loop_nxt   = loop_r;
    o_mark_all = 1'b0;
    o_valid    = 1'b0;
    o_kind     = RPS_ST_FOLL;
    o_poc      = '0;
    o_lsb_only = 1'b0;
    o_done     = 1'b0;

    if (!busy_r) begin
      if (i_start) begin
        busy_nxt = 1'b1;
        loop_nxt = '0;
      end
    end else begin
      loop_nxt = loop_r + 9'd1;
      if (loop_r == '0) begin
        o_mark_all = i_mark_all;
      end else if (loop_r <= 9'd16) begin
        if (loop_r - 9'd1 < 9'(i_lt_total)) begin
          o_valid    = 1'b1;
          o_kind     = i_lt_used[index] ? RPS_LT_CURR : RPS_LT_FOLL;
          o_poc      = i_lt_msb[index] ? i_lt_poc[index] : i_lt_poc[index] & i_lsb_mask;
          o_lsb_only = !i_lt_msb[index];
        end else begin
          loop_nxt = 9'd17;
        end
      end else if (loop_r <= 9'd32) begin
        if (loop_r - 9'd17 < 9'(i_num_neg) && !i_idr) begin
          o_valid = 1'b1;
          o_kind  = i_used0[index] ? RPS_ST_BEFORE : RPS_ST_FOLL;
          o_poc   = i_poc + 32'($signed(i_s0[index]));
        end else begin
          loop_nxt = 9'd33;
        end
      end else begin
        if (loop_r - 9'd33 < 9'(i_num_pos) && !i_idr) begin
          o_valid = 1'b1;
          o_kind  = i_used1[index] ? RPS_ST_AFTER : RPS_ST_FOLL;
          o_poc   = i_poc + 32'($signed(i_s1[index]));
        end else begin
          o_done   = 1'b1;
          busy_nxt = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      loop_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      loop_r <= loop_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r;
  endproperty
  assert property (p_start_idle);

  property p_loop_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> loop_r <= 9'd49;
  endproperty
  assert property (p_loop_bounded);
`endif

endmodule
