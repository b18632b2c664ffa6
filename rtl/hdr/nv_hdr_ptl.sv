module nv_hdr_ptl
  import nv_hdr_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_start,
  input  logic [2:0]  i_max_sub_layers_minus1,
  input  logic        i_abort,
  output logic        o_done,
  output logic        o_profile_ok,
  output logic        o_fail,
  output logic [7:0]  o_fail_detail,
  // limits of general_level_idc, Table A.8
  output logic [25:0] o_max_luma_ps,
  output logic [14:0] o_max_side,
  // field reader
  output rd_req_t     o_rd,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rd_rsp_t     i_rd
  /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [4:0] {
    T_IDLE,
    T_SPACE,
    T_TIER,
    T_PROFILE,
    T_COMPAT,
    T_FLAGS,
    T_RESERVED,
    T_RESERVED_END,
    T_INBLD,
    T_LEVEL,
    T_SUBFLAGS,
    T_SUBRES,
    T_SUBLAYER,
    T_SUB_SPACE,
    T_LEVEL_CHECK,
    T_SUB_TIER,
    T_SUB_PROFILE,
    T_SUB_FLAGS,
    T_SUB_RESERVED,
    T_SUB_RESERVED_END,
    T_SUB_INBLD,
    T_SUB_LEVEL
  } ptl_state_e;

  ptl_state_e   state_r;
  ptl_state_e   state_nxt;
  logic [2:0]   sub_layers_r;
  logic [2:0]   sub_layers_nxt;
  logic [2:0]   count_r;
  logic [2:0]   count_nxt;
  logic [13:0]  sub_flags_r;
  logic [13:0]  sub_flags_nxt;
  logic [5:0]   flag_r;
  logic [5:0]   flag_nxt;
  logic         sub_level_r;
  logic         sub_level_nxt;
  logic         profile_ok_r;
  logic         profile_ok_nxt;
  logic         fail;
  logic [7:0]   level_r;
  logic [7:0]   level_nxt;
  logic         level_known;

  always_comb begin
    state_nxt      = state_r;
    sub_layers_nxt = sub_layers_r;
    count_nxt      = count_r;
    sub_flags_nxt  = sub_flags_r;
    flag_nxt       = flag_r;
    sub_level_nxt  = sub_level_r;
    profile_ok_nxt = profile_ok_r;
    level_nxt      = level_r;
    fail           = 1'b0;
    o_done         = 1'b0;
    o_rd     = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};

    case (state_r)
      T_IDLE: begin
        if (i_start) begin
          sub_layers_nxt = i_max_sub_layers_minus1;
          count_nxt      = '0;
          profile_ok_nxt = 1'b0;
          state_nxt      = T_SPACE;
        end
      end

      T_SPACE: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd2;
        if (i_rd.done) begin
          fail      = i_rd.value[1:0] != 2'd0;
          state_nxt = T_TIER;
        end
      end
      T_TIER: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = T_PROFILE;
        end
      end
      T_PROFILE: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd5;
        if (i_rd.done) begin
          profile_ok_nxt = i_rd.value[4:0] == 5'd1 || i_rd.value[4:0] == 5'd2 || i_rd.value[4:0] == 5'd4;
          flag_nxt       = '0;
          state_nxt      = T_COMPAT;
        end
      end
      // general_profile_compatibility_flag[j], one flag a read, of which 1, 2 and 4 admit the profile
      T_COMPAT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          if (i_rd.value[0] && (flag_r == 6'd1 || flag_r == 6'd2 || flag_r == 6'd4)) begin
            profile_ok_nxt = 1'b1;
          end
          flag_nxt = flag_r + 6'd1;
          if (flag_r == 6'd31) begin
            flag_nxt  = '0;
            state_nxt = T_FLAGS;
          end
        end
      end
      // the four source flags one a read, then general_reserved_zero_43bits, one element in two reads
      T_FLAGS: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        if (i_rd.done) begin
          flag_nxt = flag_r + 6'd1;
          if (flag_r == 6'd3) begin
            state_nxt = T_RESERVED;
          end
        end
      end
      T_RESERVED: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd32;
        if (i_rd.done) begin
          state_nxt = T_RESERVED_END;
        end
      end
      T_RESERVED_END: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd11;
        o_rd.cont  = 1'b1;
        if (i_rd.done) begin
          state_nxt = T_INBLD;
        end
      end
      T_INBLD: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        if (i_rd.done) begin
          state_nxt = T_LEVEL;
        end
      end
      T_LEVEL: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd8;
        if (i_rd.done) begin
          count_nxt     = '0;
          flag_nxt      = '0;
          sub_flags_nxt = '0;
          level_nxt     = i_rd.value[7:0];
          state_nxt     = T_LEVEL_CHECK;
        end
      end
      // a registered level, so that the table stays off the reader's path
      T_LEVEL_CHECK: begin
        if (!level_known) begin
          fail = 1'b1;
        end else if (sub_layers_r == '0) begin
          o_done    = 1'b1;
          state_nxt = T_IDLE;
        end else begin
          state_nxt = T_SUBFLAGS;
        end
      end
      // profile present flag of sub-layer i at bit 13-2i, level present at 12-2i
      T_SUBFLAGS: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          sub_flags_nxt[4'd13 - flag_r[3:0]] = i_rd.value[0];
          flag_nxt = flag_r + 6'd1;
          if (flag_r[3:0] == {sub_layers_r, 1'b0} - 4'd1) begin
            flag_nxt  = 6'(sub_layers_r);
            state_nxt = T_SUBRES;
          end
        end
      end
      // reserved_zero_2bits[i], one element a read
      T_SUBRES: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd2;
        if (i_rd.done) begin
          flag_nxt = flag_r + 6'd1;
          if (flag_r == 6'd7) begin
            state_nxt = T_SUBLAYER;
          end
        end
      end
      T_SUBLAYER: begin
        if (count_r == sub_layers_r) begin
          o_done    = 1'b1;
          state_nxt = T_IDLE;
        end else begin
          sub_level_nxt = sub_flags_r[12];
          sub_flags_nxt = {sub_flags_r[11:0], 2'b00};
          count_nxt     = count_r + 3'd1;
          state_nxt     = sub_flags_r[13] ? T_SUB_SPACE : sub_flags_r[12] ? T_SUB_LEVEL : T_SUBLAYER;
        end
      end

      // sub_layer_profile( ) and sub_layer_level_idc of a present sub-layer, element by element: any value
      T_SUB_SPACE: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd2;
        if (i_rd.done) begin
          state_nxt = T_SUB_TIER;
        end
      end
      T_SUB_TIER: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        if (i_rd.done) begin
          state_nxt = T_SUB_PROFILE;
        end
      end
      T_SUB_PROFILE: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd5;
        if (i_rd.done) begin
          flag_nxt  = '0;
          state_nxt = T_SUB_FLAGS;
        end
      end
      // the 32 compatibility flags and the four source flags
      T_SUB_FLAGS: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        if (i_rd.done) begin
          flag_nxt = flag_r + 6'd1;
          if (flag_r == 6'd35) begin
            state_nxt = T_SUB_RESERVED;
          end
        end
      end
      T_SUB_RESERVED: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd32;
        if (i_rd.done) begin
          state_nxt = T_SUB_RESERVED_END;
        end
      end
      T_SUB_RESERVED_END: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd11;
        o_rd.cont  = 1'b1;
        if (i_rd.done) begin
          state_nxt = T_SUB_INBLD;
        end
      end
      T_SUB_INBLD: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        if (i_rd.done) begin
          state_nxt = sub_level_r ? T_SUB_LEVEL : T_SUBLAYER;
        end
      end
      T_SUB_LEVEL: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd8;
        if (i_rd.done) begin
          state_nxt = T_SUBLAYER;
        end
      end

      default: begin
        state_nxt = T_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = T_IDLE;
    end
  end

  // Table A.8
  always_comb begin
    level_known   = 1'b1;
    o_max_luma_ps = 26'd35_651_584;
    o_max_side    = 15'd16_888;
    case (level_r)
      8'd30: begin
        o_max_luma_ps = 26'd36_864;
        o_max_side    = 15'd543;
      end
      8'd60: begin
        o_max_luma_ps = 26'd122_880;
        o_max_side    = 15'd991;
      end
      8'd63: begin
        o_max_luma_ps = 26'd245_760;
        o_max_side    = 15'd1_402;
      end
      8'd90: begin
        o_max_luma_ps = 26'd552_960;
        o_max_side    = 15'd2_103;
      end
      8'd93: begin
        o_max_luma_ps = 26'd983_040;
        o_max_side    = 15'd2_804;
      end
      8'd120, 8'd123: begin
        o_max_luma_ps = 26'd2_228_224;
        o_max_side    = 15'd4_222;
      end
      8'd150, 8'd153, 8'd156: begin
        o_max_luma_ps = 26'd8_912_896;
        o_max_side    = 15'd8_444;
      end
      // level 8.5 of later editions is held to level 6.2's picture limits
      8'd180, 8'd183, 8'd186, 8'd255: begin
      end
      default: begin
        level_known = 1'b0;
      end
    endcase
  end

  assign o_profile_ok  = profile_ok_r;
  assign o_fail        = fail && state_r != T_IDLE;
  assign o_fail_detail = 8'd112 + 8'(state_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= T_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sub_layers_r <= sub_layers_nxt;
    count_r      <= count_nxt;
    sub_flags_r  <= sub_flags_nxt;
    flag_r       <= flag_nxt;
    sub_level_r  <= sub_level_nxt;
    profile_ok_r <= profile_ok_nxt;
    level_r      <= level_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == T_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_sub_layers_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) state_r != T_IDLE |-> count_r <= sub_layers_r;
  endproperty
  assert property (p_sub_layers_bounded);
`endif

endmodule
