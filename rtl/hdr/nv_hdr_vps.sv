module nv_hdr_vps
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  logic        i_start,
  input  logic        i_abort,
  output logic        o_done,
  output logic [3:0]  o_id,
  output logic        o_fail,
  output err_class_e  o_fail_class,
  output logic [7:0]  o_fail_detail,
  output logic        o_fail_at_end,
  output logic        o_at_stop,
  // field reader and the rest of the NAL unit
  output rd_req_t     o_rd,
  input  rd_rsp_t     i_rd,
  // profile_tier_level( ) and hrd_parameters( ) in the parameter-set parser's own parsers
  output logic [2:0]  o_sub_layers,
  output logic [5:0]  o_max_layer_id,
  output logic        o_ptl_start,
  input  logic        i_ptl_done,
  output logic        o_hrd_start,
  output logic        o_hrd_common,
  input  logic        i_hrd_done
);

  typedef enum logic [5:0] {
    V_IDLE,
    V_ID,
    V_FLAGS,
    V_MAX_LAYERS,
    V_SUB,
    V_NEST,
    V_RES,
    V_PTL,
    V_ORDER_FLAG,
    V_DEC_BUF,
    V_REORDER,
    V_LATENCY,
    V_MAX_LAYER_ID,
    V_NUM_SETS,
    V_SETS,
    V_SET_SKIP,
    V_TIMING,
    V_TICK,
    V_SCALE,
    V_POC_PROP,
    V_TICKS_POC,
    V_NUM_HRD,
    V_HRD,
    V_HRD_SET,
    V_CPRMS,
    V_HRD_WAIT,
    V_EXT,
    V_STOP,
    V_DONE,
    V_TAIL,
    V_EXT_END,
    V_DEC_ORDER,
    V_REORDER_ORDER
  } vps_state_e;

  vps_state_e   state_r;
  vps_state_e   state_nxt;
  logic [3:0]   id_r;
  logic [3:0]   id_nxt;
  logic [2:0]   sub_layers_r;
  logic [2:0]   sub_layers_nxt;
  logic [6:0]   count_r;
  logic [6:0]   count_nxt;
  logic [7:0]   skip_r;
  logic [7:0]   skip_nxt;
  logic         base_internal_r;
  logic         base_internal_nxt;
  logic [3:0]   dec_buf_r;
  logic [3:0]   dec_buf_nxt;
  logic [3:0]   dec_buf_prev_r;
  logic [3:0]   dec_buf_prev_nxt;
  logic [3:0]   reorder_r;
  logic [3:0]   reorder_nxt;
  logic [3:0]   reorder_prev_r;
  logic [3:0]   reorder_prev_nxt;
  logic         first_layer_r;
  logic         first_layer_nxt;
  logic [5:0]   max_layer_id_r;
  logic [5:0]   max_layer_id_nxt;
  logic [9:0]   layer_sets_r;
  logic [9:0]   layer_sets_nxt;
  logic [10:0]  loop_r;
  logic [10:0]  loop_nxt;
  logic [10:0]  num_hrd_r;
  logic [10:0]  num_hrd_nxt;
  logic         fail;
  err_class_e   fail_class;

  always_comb begin
    state_nxt         = state_r;
    id_nxt            = id_r;
    sub_layers_nxt    = sub_layers_r;
    count_nxt         = count_r;
    skip_nxt          = skip_r;
    base_internal_nxt = base_internal_r;
    dec_buf_nxt       = dec_buf_r;
    reorder_nxt       = reorder_r;
    dec_buf_prev_nxt  = dec_buf_prev_r;
    reorder_prev_nxt  = reorder_prev_r;
    first_layer_nxt   = first_layer_r;
    max_layer_id_nxt  = max_layer_id_r;
    layer_sets_nxt    = layer_sets_r;
    loop_nxt          = loop_r;
    num_hrd_nxt       = num_hrd_r;
    fail              = 1'b0;
    fail_class        = ERR_SYNTAX_RANGE;
    o_done            = 1'b0;
    o_ptl_start       = 1'b0;
    o_hrd_start       = 1'b0;
    o_hrd_common      = 1'b1;
    o_rd   = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};

    case (state_r)
      V_IDLE: begin
        if (i_start) begin
          state_nxt = V_ID;
        end
      end

      V_ID: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd4;
        if (i_rd.done) begin
          id_nxt    = i_rd.value[3:0];
          count_nxt = '0;
          state_nxt = V_FLAGS;
        end
      end
      // vps_base_layer_internal_flag, then vps_base_layer_available_flag
      V_FLAGS: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = 7'd1;
          if (count_r == '0) begin
            base_internal_nxt = i_rd.value[0];
          end else begin
            state_nxt = V_MAX_LAYERS;
          end
        end
      end
      V_MAX_LAYERS: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd6;
        if (i_rd.done) begin
          state_nxt = V_SUB;
        end
      end
      V_SUB: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd3;
        if (i_rd.done) begin
          fail           = i_rd.value > 32'd6;
          sub_layers_nxt = i_rd.value[2:0];
          state_nxt      = V_NEST;
        end
      end
      V_NEST: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          fail      = sub_layers_r == '0 && !i_rd.value[0];
          state_nxt = V_RES;
        end
      end
      V_RES: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd16;
        if (i_rd.done) begin
          fail      = i_rd.value[15:0] != 16'hffff;
          o_ptl_start = !fail;
          state_nxt   = V_PTL;
        end
      end
      V_PTL: begin
        if (i_ptl_done) begin
          state_nxt = V_ORDER_FLAG;
        end
      end
      V_ORDER_FLAG: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt       = i_rd.value[0] ? '0 : 7'(sub_layers_r);
          first_layer_nxt = 1'b1;
          state_nxt       = V_DEC_BUF;
        end
      end
      V_DEC_BUF: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail             = i_rd.value > 32'd15;
          dec_buf_prev_nxt = dec_buf_r;
          dec_buf_nxt      = i_rd.value[3:0];
          state_nxt        = V_DEC_ORDER;
        end
      end
      V_REORDER: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail             = i_rd.value > 32'(dec_buf_r);
          reorder_prev_nxt = reorder_r;
          reorder_nxt      = i_rd.value[3:0];
          state_nxt        = V_REORDER_ORDER;
        end
      end
      // neither count may fall from one sub-layer to the next, compared in a cycle without a read to keep
      // the compare off the reader's path
      V_DEC_ORDER: begin
        fail      = !first_layer_r && dec_buf_r < dec_buf_prev_r;
        state_nxt = V_REORDER;
      end
      V_REORDER_ORDER: begin
        fail      = !first_layer_r && reorder_r < reorder_prev_r;
        state_nxt = V_LATENCY;
      end
      V_LATENCY: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail            = i_rd.value == 32'hffff_ffff;
          count_nxt       = count_r + 7'd1;
          first_layer_nxt = 1'b0;
          state_nxt       = count_r == 7'(sub_layers_r) ? V_MAX_LAYER_ID : V_DEC_BUF;
        end
      end
      V_MAX_LAYER_ID: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd6;
        if (i_rd.done) begin
          fail             = i_rd.value[5:0] == 6'd63;
          max_layer_id_nxt = i_rd.value[5:0];
          state_nxt        = V_NUM_SETS;
        end
      end
      V_NUM_SETS: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail           = i_rd.value > 32'd1023;
          layer_sets_nxt = i_rd.value[9:0];
          loop_nxt       = 11'd1;
          state_nxt      = V_SETS;
        end
      end
      // layer_id_included_flag of every layer set after the first, one flag a read: any value
      V_SETS: begin
        if (loop_r > 11'(layer_sets_r)) begin
          state_nxt = V_TIMING;
        end else begin
          skip_nxt  = 8'(max_layer_id_r) + 8'd1;
          loop_nxt  = loop_r + 11'd1;
          state_nxt = V_SET_SKIP;
        end
      end
      V_SET_SKIP: begin
        if (skip_r == '0) begin
          state_nxt = V_SETS;
        end else begin
          o_rd.valid = 1'b1;
          o_rd.kind  = RD_SKIP;
          if (i_rd.done) begin
            skip_nxt = skip_r - 8'd1;
          end
        end
      end
      V_TIMING: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? V_TICK : V_EXT;
        end
      end
      V_TICK, V_SCALE: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd32;
        if (i_rd.done) begin
          fail      = i_rd.value == '0;
          state_nxt = state_r == V_TICK ? V_SCALE : V_POC_PROP;
        end
      end
      V_POC_PROP: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? V_TICKS_POC : V_NUM_HRD;
        end
      end
      V_TICKS_POC: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value == 32'hffff_ffff;
          state_nxt = V_NUM_HRD;
        end
      end
      V_NUM_HRD: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail        = i_rd.value > 32'(layer_sets_r) + 32'd1;
          num_hrd_nxt = i_rd.value[10:0];
          loop_nxt    = '0;
          state_nxt   = V_HRD;
        end
      end
      V_HRD: begin
        state_nxt = loop_r == num_hrd_r ? V_EXT : V_HRD_SET;
      end
      V_HRD_SET: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'(layer_sets_r) || (!base_internal_r && i_rd.value == '0);
          if (loop_r == '0) begin
            o_hrd_start = !fail;
            state_nxt   = V_HRD_WAIT;
          end else begin
            state_nxt = V_CPRMS;
          end
        end
      end
      V_CPRMS: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          o_hrd_start  = 1'b1;
          o_hrd_common = i_rd.value[0];
          state_nxt    = V_HRD_WAIT;
        end
      end
      V_HRD_WAIT: begin
        if (i_hrd_done) begin
          loop_nxt  = loop_r + 11'd1;
          state_nxt = V_HRD;
        end
      end
      // vps_extension_data_flag is ignored, and only a 1 bit after the flag is required
      V_EXT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          state_nxt = i_rd.value[0] ? V_EXT_END : V_STOP;
        end
      end
      V_EXT_END: begin
        if (i_rd.tail_ok) begin
          fail       = 1'b1;
          fail_class = ERR_RBSP_LEFTOVER;
        end else if (i_rd.tail_bad) begin
          state_nxt = V_DONE;
        end
      end
      V_STOP: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          fail       = !i_rd.value[0];
          fail_class = ERR_RBSP_LEFTOVER;
          state_nxt = V_TAIL;
        end
      end
      V_DONE: begin
        o_done    = 1'b1;
        state_nxt = V_IDLE;
      end

      // rbsp_alignment_zero_bits and the end of the NAL unit
      V_TAIL: begin
        if (i_rd.tail_ok) begin
          state_nxt = V_DONE;
        end else if (i_rd.tail_bad) begin
          fail       = 1'b1;
          fail_class = ERR_RBSP_LEFTOVER;
        end
      end


      default: begin
        state_nxt = V_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = V_IDLE;
    end
  end

  assign o_id           = id_r;
  assign o_sub_layers   = sub_layers_r;
  assign o_max_layer_id = max_layer_id_r;
  assign o_fail         = fail && state_r != V_IDLE;
  assign o_fail_class   = fail_class;
  assign o_fail_detail  = 8'd64 + 8'(state_r);
  assign o_fail_at_end  = state_r == V_EXT_END;
  assign o_at_stop     = state_r == V_STOP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= V_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    id_r            <= id_nxt;
    sub_layers_r    <= sub_layers_nxt;
    count_r         <= count_nxt;
    skip_r          <= skip_nxt;
    base_internal_r <= base_internal_nxt;
    dec_buf_r       <= dec_buf_nxt;
    reorder_r       <= reorder_nxt;
    dec_buf_prev_r  <= dec_buf_prev_nxt;
    reorder_prev_r  <= reorder_prev_nxt;
    first_layer_r   <= first_layer_nxt;
    max_layer_id_r  <= max_layer_id_nxt;
    layer_sets_r    <= layer_sets_nxt;
    loop_r          <= loop_nxt;
    num_hrd_r       <= num_hrd_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == V_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_hrd_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == V_HRD_WAIT |-> loop_r < num_hrd_r;
  endproperty
  assert property (p_hrd_count_bounded);
`endif

endmodule
