module nv_hdr_vui
  import nv_hdr_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_start,
  input  logic        i_abort,
  output logic        o_busy,
  output logic        o_done,
  // hrd_parameters( ) in the parameter-set parser's own parser
  output logic        o_hrd_start,
  input  logic        i_hrd_done,
  output logic        o_fail,
  output logic [7:0]  o_fail_detail,
  // field reader
  output rd_req_t     o_rd,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rd_rsp_t     i_rd
  /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [4:0] {
    U_IDLE,
    U_AR_FLAG,
    U_AR_IDC,
    U_OVERSCAN,
    U_SAR,
    U_OVERSCAN_APP,
    U_SIGNAL,
    U_SIGNAL_FIELDS,
    U_CHROMA_LOC,
    U_COLOUR,
    U_CHROMA_SITE,
    U_FIELD_FLAGS,
    U_DISPLAY,
    U_DISPLAY_OFFSET,
    U_TIMING,
    U_TICK,
    U_RESTRICT,
    U_SCALE,
    U_POC_PROP,
    U_TICKS_POC,
    U_HRD,
    U_HRD_WAIT,
    U_RESTRICT_FLAGS,
    U_SEGMENT,
    U_BYTES,
    U_BITS,
    U_MV,
    U_SIGNAL_FLAGS,
    U_MV_H
  } vui_state_e;

  vui_state_e  state_r;
  vui_state_e  state_nxt;
  logic [6:0]  count_r;
  logic [6:0]  count_nxt;
  logic        done_r;
  logic        done_nxt;
  logic        fail;

  always_comb begin
    state_nxt  = state_r;
    count_nxt  = count_r;
    done_nxt   = 1'b0;
    o_hrd_start = 1'b0;
    fail       = 1'b0;
    o_rd = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};

    case (state_r)
      U_IDLE: begin
        if (i_start) begin
          state_nxt = U_AR_FLAG;
        end
      end

      U_AR_FLAG: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? U_AR_IDC : U_OVERSCAN;
        end
      end
      U_AR_IDC: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd8;
        if (i_rd.done) begin
          count_nxt = '0;
          state_nxt = i_rd.value[7:0] == 8'd255 ? U_SAR : U_OVERSCAN;
        end
      end
      // sar_width, then sar_height
      U_SAR: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd16;
        if (i_rd.done) begin
          count_nxt = 7'd1;
          if (count_r != '0) begin
            state_nxt = U_OVERSCAN;
          end
        end
      end
      U_OVERSCAN: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? U_OVERSCAN_APP : U_SIGNAL;
        end
      end
      U_OVERSCAN_APP: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = U_SIGNAL;
        end
      end
      U_SIGNAL: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? U_SIGNAL_FIELDS : U_CHROMA_LOC;
        end
      end
      U_SIGNAL_FIELDS: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd3;
        if (i_rd.done) begin
          count_nxt = '0;
          state_nxt = U_SIGNAL_FLAGS;
        end
      end
      // video_full_range_flag, then colour_description_present_flag
      U_SIGNAL_FLAGS: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = 7'd1;
          if (count_r != '0) begin
            count_nxt = '0;
            state_nxt = i_rd.value[0] ? U_COLOUR : U_CHROMA_LOC;
          end
        end
      end
      // colour_primaries, transfer_characteristics and matrix_coeffs
      U_COLOUR: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd8;
        if (i_rd.done) begin
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd2) begin
            state_nxt = U_CHROMA_LOC;
          end
        end
      end
      U_CHROMA_LOC: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = '0;
          state_nxt = i_rd.value[0] ? U_CHROMA_SITE : U_FIELD_FLAGS;
        end
      end
      U_CHROMA_SITE: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value > 32'd5;
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd1) begin
            count_nxt = '0;
            state_nxt = U_FIELD_FLAGS;
          end
        end
      end
      // neutral_chroma_indication_flag, field_seq_flag and frame_field_info_present_flag
      U_FIELD_FLAGS: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd2) begin
            state_nxt = U_DISPLAY;
          end
        end
      end
      U_DISPLAY: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = '0;
          state_nxt = i_rd.value[0] ? U_DISPLAY_OFFSET : U_TIMING;
        end
      end
      U_DISPLAY_OFFSET: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value > 32'd8192;
          count_nxt = count_r + 7'd1;
          state_nxt = count_r == 7'd3 ? U_TIMING : U_DISPLAY_OFFSET;
        end
      end
      U_TIMING: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? U_TICK : U_RESTRICT;
        end
      end
      U_TICK, U_SCALE: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd32;
        if (i_rd.done) begin
          fail      = i_rd.value == '0;
          state_nxt = state_r == U_TICK ? U_SCALE : U_POC_PROP;
        end
      end
      U_POC_PROP: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? U_TICKS_POC : U_HRD;
        end
      end
      U_TICKS_POC: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value == 32'hffff_ffff;
          state_nxt = U_HRD;
        end
      end
      U_HRD: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          o_hrd_start = i_rd.value[0];
          state_nxt   = i_rd.value[0] ? U_HRD_WAIT : U_RESTRICT;
        end
      end
      U_HRD_WAIT: begin
        if (i_hrd_done) begin
          state_nxt = U_RESTRICT;
        end
      end
      U_RESTRICT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = '0;
          if (i_rd.value[0]) begin
            state_nxt = U_RESTRICT_FLAGS;
          end else begin
            done_nxt  = 1'b1;
            state_nxt = U_IDLE;
          end
        end
      end
      // tiles_fixed_structure_flag, motion_vectors_over_pic_boundaries_flag and restricted_ref_pic_lists_flag
      U_RESTRICT_FLAGS: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd2) begin
            state_nxt = U_SEGMENT;
          end
        end
      end
      U_SEGMENT: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value > 32'd4095;
          state_nxt = U_BYTES;
        end
      end
      // max_bytes_per_pic_denom, max_bits_per_min_cu_denom and log2_max_mv_length_horizontal, each up to 16
      U_BYTES, U_BITS, U_MV_H: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value > 32'd16;
          state_nxt = state_r == U_BYTES ? U_BITS : state_r == U_BITS ? U_MV_H : U_MV;
        end
      end
      // log2_max_mv_length_vertical
      U_MV: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value > 32'd15;
          done_nxt  = 1'b1;
          state_nxt = U_IDLE;
        end
      end

      default: begin
        state_nxt = U_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = U_IDLE;
    end
  end

  assign o_busy        = state_r != U_IDLE;
  assign o_done        = done_r;
  assign o_fail        = fail && state_r != U_IDLE;
  assign o_fail_detail = 8'd192 + 8'(state_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= U_IDLE;
      count_r <= '0;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      done_r  <= done_nxt;
    end
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == U_IDLE;
  endproperty
  assert property (p_start_idle);
`endif

endmodule
