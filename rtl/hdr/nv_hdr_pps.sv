module nv_hdr_pps
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_start,
  input  logic                           i_abort,
  output logic                           o_done,
  output logic                           o_fail,
  output err_class_e                     o_fail_class,
  output logic [7:0]                     o_fail_detail,
  output logic                           o_fail_at_end,
  output logic                           o_at_stop,
  // field reader
  output rd_req_t                        o_rd,
  input  rd_rsp_t                        i_rd,
  // scaling_list_data( ) in the parameter-set parser's own parser
  output logic                           o_scaling_start,
  input  logic                           i_scaling_done,
  // parsed set
  output pps_rec_t                       o_pps,
  output logic [MAX_TILE_COLS-1:0][7:0]  o_col_w,
  output logic [MAX_TILE_ROWS-1:0][7:0]  o_row_h
);

  typedef enum logic [5:0] {
    P_IDLE,
    P_ID,
    P_SPS,
    P_FLAGS1,
    P_REF_L0,
    P_REF_L1,
    P_INIT_QP,
    P_FLAGS2,
    P_DIFF_QP,
    P_CB,
    P_CR,
    P_FLAGS3,
    P_TILE_COLS,
    P_TILE_ROWS,
    P_UNIFORM,
    P_COL_W,
    P_ROW_H,
    P_LF_TILES,
    P_LF_SLICES,
    P_DBK_CTRL,
    P_DBK_OVERRIDE,
    P_DBK_DISABLE,
    P_LISTS_MOD,
    P_EXT_HDR,
    P_BETA,
    P_TC,
    P_SCALING,
    P_MERGE,
    P_EXT,
    P_STOP,
    P_SCALING_WAIT,
    P_TAIL,
    P_EXT_END,
    P_EXT_FLAGS,
    P_RX_TSKIP,
    P_RX_CCP,
    P_RX_CQO,
    P_RX_SAO_LUMA,
    P_RX_SAO_CHROMA
  } pps_state_e;

  pps_state_e                     state_r;
  pps_state_e                     state_nxt;
  pps_rec_t                       pps_r;
  pps_rec_t                       pps_nxt;
  logic [MAX_TILE_COLS-1:0][7:0]  col_w_r;
  logic [MAX_TILE_COLS-1:0][7:0]  col_w_nxt;
  logic [MAX_TILE_ROWS-1:0][7:0]  row_h_r;
  logic [MAX_TILE_ROWS-1:0][7:0]  row_h_nxt;
  logic [6:0]                     count_r;
  logic [6:0]                     count_nxt;
  logic                           ext_data_r;
  logic                           ext_data_nxt;
  logic [7:0]                     run_r;
  logic [7:0]                     run_nxt;
  logic [2:0]                     run_width;
  logic [7:0]                     run_value;
  logic                           fail;
  err_class_e                     fail_class;

  // the elements of a run read so far, followed by the one being read
  assign run_width = state_r == P_FLAGS1 && count_r == 7'd2 ? 3'd3 :
                     state_r == P_EXT_FLAGS && count_r == 7'd1 ? 3'd7 : 3'd1;
  assign run_value = 8'(({8'd0, run_r} << run_width) | 16'(i_rd.value[6:0]));

  always_comb begin
    state_nxt       = state_r;
    pps_nxt         = pps_r;
    col_w_nxt       = col_w_r;
    row_h_nxt       = row_h_r;
    count_nxt       = count_r;
    ext_data_nxt    = ext_data_r;
    run_nxt         = run_r;
    fail            = 1'b0;
    fail_class      = ERR_SYNTAX_RANGE;
    o_done          = 1'b0;
    o_scaling_start = 1'b0;
    o_rd      = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};

    case (state_r)
      P_IDLE: begin
        if (i_start) begin
          pps_nxt   = '0;
          col_w_nxt = '0;
          row_h_nxt = '0;
          state_nxt = P_ID;
        end
      end

      P_ID: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail           = i_rd.value > 32'd63;
          pps_nxt.pps_id = i_rd.value[5:0];
          state_nxt      = P_SPS;
        end
      end
      P_SPS: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail           = i_rd.value > 32'd15;
          pps_nxt.sps_id = i_rd.value[3:0];
          count_nxt      = '0;
          state_nxt      = P_FLAGS1;
        end
      end
      // runs of short elements are read one element a cycle, so that a unit that ends inside one is recorded at
      // the element it ends in
      P_FLAGS1: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'(run_width);
        if (i_rd.done) begin
          run_nxt   = run_value;
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd4) begin
            pps_nxt.dependent_slices    = run_value[6];
            pps_nxt.output_flag_present = run_value[5];
            pps_nxt.num_extra_bits      = run_value[4:2];
            pps_nxt.sign_data_hiding    = run_value[1];
            pps_nxt.cabac_init_present  = run_value[0];
            state_nxt = P_REF_L0;
          end
        end
      end
      P_REF_L0, P_REF_L1: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd14;
          if (state_r == P_REF_L0) begin
            pps_nxt.num_ref_l0_default_minus1 = i_rd.value[3:0];
            state_nxt = P_REF_L1;
          end else begin
            pps_nxt.num_ref_l1_default_minus1 = i_rd.value[3:0];
            state_nxt = P_INIT_QP;
          end
        end
      end
      // the bit-depth dependent limit is checked with the SPS at activation
      P_INIT_QP: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SE;
        if (i_rd.done) begin
          fail = $signed(i_rd.value) < -32'sd62 || $signed(i_rd.value) > 32'sd25;
          pps_nxt.init_qp_minus26 = 7'(i_rd.value);
          count_nxt = '0;
          state_nxt = P_FLAGS2;
        end
      end
      P_FLAGS2: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          run_nxt   = run_value;
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd2) begin
            pps_nxt.constrained_intra_pred = run_value[2];
            pps_nxt.transform_skip_enabled = run_value[1];
            pps_nxt.cu_qp_delta_enabled    = run_value[0];
            state_nxt = run_value[0] ? P_DIFF_QP : P_CB;
          end
        end
      end
      P_DIFF_QP: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd3;
          pps_nxt.diff_cu_qp_delta_depth = i_rd.value[2:0];
          state_nxt = P_CB;
        end
      end
      P_CB, P_CR: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SE;
        if (i_rd.done) begin
          fail = $signed(i_rd.value) < -32'sd12 || $signed(i_rd.value) > 32'sd12;
          if (state_r == P_CB) begin
            pps_nxt.cb_qp_offset = 5'(i_rd.value);
            state_nxt = P_CR;
          end else begin
            pps_nxt.cr_qp_offset = 5'(i_rd.value);
            count_nxt = '0;
            state_nxt = P_FLAGS3;
          end
        end
      end
      P_FLAGS3: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          run_nxt   = run_value;
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd5) begin
            pps_nxt.slice_chroma_qp_offsets_present = run_value[5];
            pps_nxt.weighted_pred                   = run_value[4];
            pps_nxt.weighted_bipred                 = run_value[3];
            pps_nxt.transquant_bypass_enabled       = run_value[2];
            pps_nxt.tiles_enabled                   = run_value[1];
            pps_nxt.entropy_coding_sync             = run_value[0];
            pps_nxt.uniform_spacing                 = 1'b1;
            pps_nxt.loop_filter_across_tiles        = 1'b1;
            count_nxt = '0;
            state_nxt = run_value[1] ? P_TILE_COLS : P_LF_SLICES;
          end
        end
      end
      P_TILE_COLS, P_TILE_ROWS: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          if (state_r == P_TILE_COLS) begin
            fail = i_rd.value > 32'(MAX_TILE_COLS - 1);
            pps_nxt.num_tile_cols_minus1 = i_rd.value[4:0];
            state_nxt = P_TILE_ROWS;
          end else begin
            fail = i_rd.value > 32'(MAX_TILE_ROWS - 1) || (i_rd.value == '0 && pps_r.num_tile_cols_minus1 == '0);
            pps_nxt.num_tile_rows_minus1 = i_rd.value[4:0];
            state_nxt = P_UNIFORM;
          end
        end
      end
      P_UNIFORM: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          pps_nxt.uniform_spacing = i_rd.value[0];
          count_nxt = '0;
          if (i_rd.value[0]) begin
            state_nxt = P_LF_TILES;
          end else begin
            state_nxt = pps_r.num_tile_cols_minus1 != '0 ? P_COL_W :
                        pps_r.num_tile_rows_minus1 != '0 ? P_ROW_H : P_LF_TILES;
          end
        end
      end
      P_COL_W, P_ROW_H: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail      = i_rd.value > 32'd255;
          count_nxt = count_r + 7'd1;
          if (state_r == P_COL_W) begin
            col_w_nxt[count_r[4:0]] = i_rd.value[7:0];
            if (count_r + 7'd1 == 7'(pps_r.num_tile_cols_minus1)) begin
              count_nxt = '0;
              state_nxt = pps_r.num_tile_rows_minus1 != '0 ? P_ROW_H : P_LF_TILES;
            end
          end else begin
            row_h_nxt[count_r[4:0]] = i_rd.value[7:0];
            if (count_r + 7'd1 == 7'(pps_r.num_tile_rows_minus1)) begin
              state_nxt = P_LF_TILES;
            end
          end
        end
      end
      P_LF_TILES, P_LF_SLICES, P_DBK_CTRL, P_DBK_OVERRIDE, P_DBK_DISABLE, P_LISTS_MOD, P_EXT_HDR: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          case (state_r)
            P_LF_TILES: begin
              pps_nxt.loop_filter_across_tiles = i_rd.value[0];
              state_nxt = P_LF_SLICES;
            end
            P_LF_SLICES: begin
              pps_nxt.loop_filter_across_slices = i_rd.value[0];
              state_nxt = P_DBK_CTRL;
            end
            P_DBK_CTRL: begin
              state_nxt = i_rd.value[0] ? P_DBK_OVERRIDE : P_SCALING;
            end
            P_DBK_OVERRIDE: begin
              pps_nxt.deblocking_override_enabled = i_rd.value[0];
              state_nxt = P_DBK_DISABLE;
            end
            P_DBK_DISABLE: begin
              pps_nxt.deblocking_disabled = i_rd.value[0];
              state_nxt = i_rd.value[0] ? P_SCALING : P_BETA;
            end
            P_LISTS_MOD: begin
              pps_nxt.lists_modification_present = i_rd.value[0];
              state_nxt = P_MERGE;
            end
            default: begin
              pps_nxt.slice_header_extension_present = i_rd.value[0];
              state_nxt = P_EXT;
            end
          endcase
        end
      end
      P_BETA, P_TC: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_SE;
        if (i_rd.done) begin
          fail = $signed(i_rd.value) < -32'sd6 || $signed(i_rd.value) > 32'sd6;
          if (state_r == P_BETA) begin
            pps_nxt.beta_offset_div2 = 4'(i_rd.value);
            state_nxt = P_TC;
          end else begin
            pps_nxt.tc_offset_div2 = 4'(i_rd.value);
            state_nxt = P_SCALING;
          end
        end
      end
      P_SCALING: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          pps_nxt.scaling_list_present = i_rd.value[0];
          o_scaling_start = i_rd.value[0];
          state_nxt       = i_rd.value[0] ? P_SCALING_WAIT : P_LISTS_MOD;
        end
      end
      P_MERGE: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd4;
          pps_nxt.log2_parallel_merge_level = 3'(i_rd.value[2:0] + 3'd2);
          state_nxt = P_EXT_HDR;
        end
      end
      P_EXT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = '0;
          state_nxt = i_rd.value[0] ? P_EXT_FLAGS : P_STOP;
        end
      end
      // pps_range_extension_flag, then the other seven extension flags as one element, as the reference model
      // reads them
      P_EXT_FLAGS: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'(run_width);
        if (i_rd.done) begin
          run_nxt   = run_value;
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd1) begin
            ext_data_nxt = run_value[6:0] != '0;
            if (run_value[7]) begin
              state_nxt = pps_r.transform_skip_enabled ? P_RX_TSKIP : P_RX_CCP;
            end else begin
              state_nxt = run_value[6:0] != '0 ? P_EXT_END : P_STOP;
            end
          end
        end
      end

      // pps_range_extension( ): every tool must be off
      P_RX_TSKIP, P_RX_SAO_LUMA, P_RX_SAO_CHROMA: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail       = i_rd.value != '0;
          fail_class = ERR_UNSUPPORTED;
          state_nxt  = state_r == P_RX_TSKIP    ? P_RX_CCP :
                       state_r == P_RX_SAO_LUMA ? P_RX_SAO_CHROMA :
                       ext_data_r               ? P_EXT_END : P_STOP;
        end
      end
      P_RX_CCP, P_RX_CQO: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          fail       = i_rd.value[0];
          fail_class = ERR_UNSUPPORTED;
          state_nxt  = state_r == P_RX_CCP ? P_RX_CQO : P_RX_SAO_LUMA;
        end
      end
      P_STOP: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          fail       = !i_rd.value[0];
          fail_class = ERR_RBSP_LEFTOVER;
          state_nxt = P_TAIL;
        end
      end

      // rbsp_alignment_zero_bits and the end of the NAL unit
      P_TAIL: begin
        if (i_rd.tail_ok) begin
          o_done    = 1'b1;
          state_nxt = P_IDLE;
        end else if (i_rd.tail_bad) begin
          fail       = 1'b1;
          fail_class = ERR_RBSP_LEFTOVER;
        end
      end

      // extension data other than the range extension is ignored, and only a 1 bit after the flags or the range
      // extension is required
      P_EXT_END: begin
        if (i_rd.tail_ok) begin
          fail       = 1'b1;
          fail_class = ERR_RBSP_LEFTOVER;
        end else if (i_rd.tail_bad) begin
          o_done    = 1'b1;
          state_nxt = P_IDLE;
        end
      end
      P_SCALING_WAIT: begin
        if (i_scaling_done) begin
          state_nxt = P_LISTS_MOD;
        end
      end

      default: begin
        state_nxt = P_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = P_IDLE;
    end
  end

  assign o_fail        = fail && state_r != P_IDLE;
  assign o_fail_class  = fail_class;
  assign o_fail_detail = 8'd64 + 8'(state_r);
  assign o_fail_at_end = state_r == P_EXT_END;
  assign o_at_stop     = state_r == P_STOP;
  assign o_pps         = pps_r;
  assign o_col_w       = col_w_r;
  assign o_row_h       = row_h_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= P_IDLE;
      count_r    <= '0;
      ext_data_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      count_r    <= count_nxt;
      ext_data_r <= ext_data_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pps_r   <= pps_nxt;
    col_w_r <= col_w_nxt;
    run_r   <= run_nxt;
    row_h_r <= row_h_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == P_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_tiles_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> (pps_r.num_tile_cols_minus1 < 5'(MAX_TILE_COLS) && pps_r.num_tile_rows_minus1 < 5'(MAX_TILE_ROWS));
  endproperty
  assert property (p_tiles_in_range);
`endif

endmodule
