module nv_hdr_hrd
  import nv_hdr_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_start,
  input  logic        i_common,
  input  logic [2:0]  i_max_sub_layers_minus1,
  input  logic        i_abort,
  output logic        o_busy,
  output logic        o_done,
  output logic        o_fail,
  output logic [7:0]  o_fail_detail,
  // field reader
  output rd_req_t     o_rd,
  /* verilator lint_off UNUSEDSIGNAL */
  input  rd_rsp_t     i_rd
  /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [4:0] {
    R_IDLE,
    R_PRESENT,
    R_SUB_PIC,
    R_TICK_DIVISOR,
    R_SCALES,
    R_DU_SCALE,
    R_LENGTHS,
    R_LAYER,
    R_FIXED_GENERAL,
    R_FIXED_CVS,
    R_ELEMENTAL,
    R_LOW_DELAY,
    R_CPB_CNT,
    R_CPB,
    R_BIT_RATE,
    R_CPB_SIZE,
    R_CPB_SIZE_DU,
    R_BIT_RATE_DU,
    R_CBR,
    R_DU_REMOVAL,
    R_DU_SEI,
    R_DU_OUTPUT,
    R_ORDER
  } hrd_state_e;

  typedef enum logic [1:0] {
    RATE,
    SIZE,
    SIZE_DU,
    RATE_DU
  } cpb_element_e;

  hrd_state_e  state_r;
  hrd_state_e  state_nxt;
  logic        nal_r;
  logic        nal_nxt;
  logic        vcl_r;
  logic        vcl_nxt;
  logic        sub_pic_r;
  logic        sub_pic_nxt;
  logic [2:0]  max_sub_r;
  logic [2:0]  max_sub_nxt;
  logic [2:0]  layer_r;
  logic [2:0]  layer_nxt;
  logic        low_delay_r;
  logic        low_delay_nxt;
  logic [4:0]  cpb_cnt_r;
  logic [4:0]  cpb_cnt_nxt;
  logic [5:0]  cpb_r;
  logic [5:0]  cpb_nxt;
  // 0: NAL HRD parameters of the sub-layer, 1: VCL HRD parameters
  logic        pass_r;
  logic        pass_nxt;
  logic        done_r;
  logic        done_nxt;
  logic [1:0]  step_r;
  logic [1:0]  step_nxt;
  cpb_element_e element_r;
  cpb_element_e element_nxt;
  logic [31:0] value_r;
  logic [31:0] value_nxt;
  logic [31:0] rate_r;
  logic [31:0] rate_nxt;
  logic [31:0] size_r;
  logic [31:0] size_nxt;
  logic [31:0] size_du_r;
  logic [31:0] size_du_nxt;
  logic [31:0] rate_du_r;
  logic [31:0] rate_du_nxt;
  logic        fail;

  always_comb begin
    state_nxt     = state_r;
    nal_nxt       = nal_r;
    vcl_nxt       = vcl_r;
    sub_pic_nxt   = sub_pic_r;
    max_sub_nxt   = max_sub_r;
    layer_nxt     = layer_r;
    low_delay_nxt = low_delay_r;
    cpb_cnt_nxt   = cpb_cnt_r;
    cpb_nxt       = cpb_r;
    pass_nxt      = pass_r;
    done_nxt      = 1'b0;
    step_nxt      = step_r;
    element_nxt   = element_r;
    value_nxt     = value_r;
    rate_nxt      = rate_r;
    size_nxt      = size_r;
    size_du_nxt   = size_du_r;
    rate_du_nxt   = rate_du_r;
    fail          = 1'b0;
    o_rd    = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};

    case (state_r)
      // without the common part the flags of the previous hrd_parameters( ) of the VPS stay in force
      R_IDLE: begin
        if (i_start) begin
          max_sub_nxt = i_max_sub_layers_minus1;
          layer_nxt   = '0;
          state_nxt   = i_common ? R_PRESENT : R_LAYER;
        end
      end

      // nal_hrd_parameters_present_flag, then vcl_hrd_parameters_present_flag
      R_PRESENT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          step_nxt    = 2'd1;
          sub_pic_nxt = 1'b0;
          if (step_r == '0) begin
            nal_nxt = i_rd.value[0];
          end else begin
            vcl_nxt   = i_rd.value[0];
            step_nxt  = '0;
            state_nxt = nal_r || i_rd.value[0] ? R_SUB_PIC : R_LAYER;
          end
        end
      end
      R_SUB_PIC: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          sub_pic_nxt = i_rd.value[0];
          state_nxt   = i_rd.value[0] ? R_TICK_DIVISOR : R_SCALES;
        end
      end
      // the sub-picture fields, the scales and the lengths, one element a read: any value
      R_TICK_DIVISOR: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd8;
        if (i_rd.done) begin
          state_nxt = R_DU_REMOVAL;
        end
      end
      R_DU_REMOVAL: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd5;
        if (i_rd.done) begin
          state_nxt = R_DU_SEI;
        end
      end
      R_DU_SEI: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        if (i_rd.done) begin
          state_nxt = R_DU_OUTPUT;
        end
      end
      R_DU_OUTPUT: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd5;
        if (i_rd.done) begin
          state_nxt = R_SCALES;
        end
      end
      // bit_rate_scale, then cpb_size_scale
      R_SCALES: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd4;
        if (i_rd.done) begin
          step_nxt = 2'd1;
          if (step_r != '0) begin
            step_nxt  = '0;
            state_nxt = sub_pic_r ? R_DU_SCALE : R_LENGTHS;
          end
        end
      end
      R_DU_SCALE: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd4;
        if (i_rd.done) begin
          state_nxt = R_LENGTHS;
        end
      end
      // initial_cpb_removal_delay_length_minus1, au_cpb_removal_delay_length_minus1 and
      // dpb_output_delay_length_minus1
      R_LENGTHS: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SKIP;
        o_rd.width = 6'd5;
        if (i_rd.done) begin
          step_nxt = step_r + 2'd1;
          if (step_r == 2'd2) begin
            step_nxt  = '0;
            state_nxt = R_LAYER;
          end
        end
      end

      // per sub-layer
      R_LAYER: begin
        if (layer_r > max_sub_r) begin
          done_nxt  = 1'b1;
          state_nxt = R_IDLE;
        end else begin
          state_nxt = R_FIXED_GENERAL;
        end
      end
      R_FIXED_GENERAL: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          low_delay_nxt = 1'b0;
          cpb_cnt_nxt   = '0;
          state_nxt     = i_rd.value[0] ? R_ELEMENTAL : R_FIXED_CVS;
        end
      end
      R_FIXED_CVS: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? R_ELEMENTAL : R_LOW_DELAY;
        end
      end
      R_ELEMENTAL: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value > 32'd2047;
          state_nxt = R_CPB_CNT;
        end
      end
      R_LOW_DELAY: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          low_delay_nxt = i_rd.value[0];
          state_nxt     = R_CPB_CNT;
        end
      end
      // cpb_cnt_minus1 is present only without low delay
      R_CPB_CNT: begin
        if (low_delay_r) begin
          pass_nxt  = 1'b0;
          cpb_nxt   = '0;
          state_nxt = R_CPB;
        end else begin
          o_rd.valid = 1'b1;
          o_rd.kind  = RD_UE;
          if (i_rd.done) begin
            fail        = i_rd.value > 32'd31;
            cpb_cnt_nxt = i_rd.value[4:0];
            pass_nxt    = 1'b0;
            cpb_nxt     = '0;
            state_nxt   = R_CPB;
          end
        end
      end

      // sub_layer_hrd_parameters( ) for NAL, then for VCL
      R_CPB: begin
        if ((pass_r ? vcl_r : nal_r) && cpb_r <= {1'b0, cpb_cnt_r}) begin
          state_nxt = R_BIT_RATE;
        end else if (!pass_r) begin
          pass_nxt = 1'b1;
          cpb_nxt  = '0;
        end else begin
          layer_nxt = layer_r + 3'd1;
          state_nxt = R_LAYER;
        end
      end
      R_BIT_RATE, R_CPB_SIZE, R_CPB_SIZE_DU, R_BIT_RATE_DU: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value == 32'hffff_ffff;
          value_nxt = i_rd.value;
          case (state_r)
            R_BIT_RATE:    element_nxt = RATE;
            R_CPB_SIZE:    element_nxt = SIZE;
            R_CPB_SIZE_DU: element_nxt = SIZE_DU;
            default:       element_nxt = RATE_DU;
          endcase
          state_nxt = R_ORDER;
        end
      end
      // from the second CPB on, each bit rate must rise and each CPB size must not, checked in a cycle without
      // a read to keep the compare off the reader's path
      R_ORDER: begin
        case (element_r)
          RATE: begin
            fail      = cpb_r != '0 && value_r <= rate_r;
            rate_nxt  = value_r;
            state_nxt = R_CPB_SIZE;
          end
          SIZE: begin
            fail      = cpb_r != '0 && value_r > size_r;
            size_nxt  = value_r;
            state_nxt = sub_pic_r ? R_CPB_SIZE_DU : R_CBR;
          end
          SIZE_DU: begin
            fail        = cpb_r != '0 && value_r > size_du_r;
            size_du_nxt = value_r;
            state_nxt   = R_BIT_RATE_DU;
          end
          default: begin
            fail        = cpb_r != '0 && value_r <= rate_du_r;
            rate_du_nxt = value_r;
            state_nxt   = R_CBR;
          end
        endcase
      end
      R_CBR: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          cpb_nxt   = cpb_r + 6'd1;
          state_nxt = R_CPB;
        end
      end

      default: begin
        state_nxt = R_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      step_nxt  = '0;
      state_nxt = R_IDLE;
    end
  end

  assign o_busy        = state_r != R_IDLE;
  assign o_done        = done_r;
  assign o_fail        = fail && state_r != R_IDLE;
  assign o_fail_detail = 8'd224 + 8'(state_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= R_IDLE;
      done_r    <= 1'b0;
      step_r    <= '0;
      nal_r     <= 1'b0;
      vcl_r     <= 1'b0;
      sub_pic_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      done_r    <= done_nxt;
      step_r    <= step_nxt;
      nal_r     <= nal_nxt;
      vcl_r     <= vcl_nxt;
      sub_pic_r <= sub_pic_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    max_sub_r   <= max_sub_nxt;
    layer_r     <= layer_nxt;
    low_delay_r <= low_delay_nxt;
    cpb_cnt_r   <= cpb_cnt_nxt;
    cpb_r       <= cpb_nxt;
    pass_r      <= pass_nxt;
    element_r   <= element_nxt;
    value_r     <= value_nxt;
    rate_r      <= rate_nxt;
    size_r      <= size_nxt;
    size_du_r   <= size_du_nxt;
    rate_du_r   <= rate_du_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == R_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_layer_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) state_r != R_IDLE |-> layer_r <= max_sub_r + 3'd1;
  endproperty
  assert property (p_layer_bounded);
`endif

endmodule
