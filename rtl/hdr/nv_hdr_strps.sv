module nv_hdr_strps
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  // st_ref_pic_set( idx ) in an SPS or a slice header
  input  logic                     i_start,
  input  logic                     i_in_slice,
  input  logic [6:0]               i_idx,
  input  logic [3:0]               i_max_dec_minus1,
  // set idx of the active SPS, for short_term_ref_pic_set_idx
  input  logic                     i_load_start,
  // the set just parsed becomes the reference of the next one in an SPS
  input  logic                     i_commit,
  // the NAL unit ended on a fault
  input  logic                     i_abort,
  output logic                     o_done,
  output logic                     o_fail,
  output logic [7:0]               o_fail_detail,
  output logic                     o_busy,
  // field reader
  output logic                     o_rd_valid,
  output rd_kind_e                 o_rd_kind,
  output logic [5:0]               o_rd_width,
  input  logic                     i_rd_done,
  input  logic [31:0]              i_rd_value,
  // parameter-set RAM
  output logic                     o_ram_en,
  output logic [PS_RAM_AW-1:0]     o_ram_addr,
  input  word_t                    i_ram_rdata,
  // the derived set
  output logic [4:0]               o_num_neg,
  output logic [4:0]               o_num_pos,
  output logic [15:0]              o_used_s0,
  output logic [15:0]              o_used_s1,
  output logic [15:0][15:0]        o_s0,
  output logic [15:0][15:0]        o_s1,
  output logic [31:0]              o_count_word,
  output word_t                    o_delta_word
);

  typedef enum logic [4:0] {
    R_IDLE,
    R_INTER,
    R_DELTA_IDX,
    R_SIGN,
    R_ABS,
    R_READ_COUNT,
    R_READ_DELTA,
    R_READ_DONE,
    R_FLAG_USED,
    R_FLAG_DELTA,
    R_DERIVE,
    R_NUM_NEG,
    R_NUM_POS,
    R_S0_DELTA,
    R_S0_USED,
    R_S1_DELTA,
    R_S1_USED,
    R_FINISH
  } rps_state_e;

  // derivation phases of the inter-predicted set, in the order of the standard's equations
  typedef enum logic [2:0] {
    P_S0_FROM_S1,
    P_S0_SELF,
    P_S0_FROM_S0,
    P_S1_FROM_S0,
    P_S1_SELF,
    P_S1_FROM_S1,
    P_END
  } phase_e;

  rps_state_e          state_r;
  rps_state_e          state_nxt;
  phase_e              phase_r;
  phase_e              phase_nxt;
  logic                load_only_r;
  logic                load_only_nxt;
  logic [6:0]          ref_idx_r;
  logic [6:0]          ref_idx_nxt;
  logic                sign_r;
  logic                sign_nxt;
  logic signed [16:0]  delta_rps_r;
  logic signed [16:0]  delta_rps_nxt;
  logic [4:0]          j_r;
  logic [4:0]          j_nxt;
  logic [31:0]         flag_used_r;
  logic [31:0]         flag_used_nxt;
  logic [31:0]         flag_delta_r;
  logic [31:0]         flag_delta_nxt;
  logic [31:0]         count_word_r;
  logic [31:0]         count_word_nxt;

  logic [4:0]          cur_neg_r;
  logic [4:0]          cur_neg_nxt;
  logic [4:0]          cur_pos_r;
  logic [4:0]          cur_pos_nxt;
  logic [15:0]         cur_used0_r;
  logic [15:0]         cur_used0_nxt;
  logic [15:0]         cur_used1_r;
  logic [15:0]         cur_used1_nxt;
  logic [15:0][15:0]   cur_s0_r;
  logic [15:0][15:0]   cur_s0_nxt;
  logic [15:0][15:0]   cur_s1_r;
  logic [15:0][15:0]   cur_s1_nxt;
  logic [4:0]          ref_neg_r;
  logic [4:0]          ref_neg_nxt;
  logic [4:0]          ref_pos_r;
  logic [4:0]          ref_pos_nxt;
  logic [15:0][15:0]   ref_s0_r;
  logic [15:0][15:0]   ref_s0_nxt;
  logic [15:0][15:0]   ref_s1_r;
  logic [15:0][15:0]   ref_s1_nxt;
  logic                done_r;
  logic                done_nxt;
  logic                fail_r;
  logic                fail_nxt;
  logic [7:0]          detail_r;
  logic [7:0]          detail_nxt;

  logic [4:0]          ref_total;
  logic signed [16:0]  d_poc;
  logic                d_use;
  logic                d_used;
  logic                d_valid;
  logic                d_to_s1;
  logic signed [16:0]  s0_next;
  logic signed [16:0]  s1_next;
  logic [15:0][15:0]   unpack_s0;
  logic [15:0][15:0]   unpack_s1;
  logic [15:0]         unpack_used0;
  logic [15:0]         unpack_used1;
  logic [4:0]          unpack_neg;
  logic [31:0]         unpack_count;
  word_t               pack_delta;
  logic [15:0]         pack_used;

  assign ref_total = ref_neg_r + ref_pos_r;

  // record form: entries 0..num_neg-1 are S0, then S1, with one used mask
  assign unpack_count = i_ram_rdata[32*count_word_r[2:0] +: 32];
  assign unpack_neg   = count_word_r[4:0];

  always_comb begin
    for (int k = 0; k < 16; k++) begin
      unpack_s0[k]    = i_ram_rdata[16*k +: 16];
      unpack_used0[k] = count_word_r[10 + k];
      unpack_s1[k]    = '0;
      unpack_used1[k] = 1'b0;
      if (5'(k) + unpack_neg < 5'd16) begin
        unpack_s1[k]    = i_ram_rdata[16*(4'(5'(k) + unpack_neg)) +: 16];
        unpack_used1[k] = count_word_r[10 + 32'(4'(5'(k) + unpack_neg))];
      end
    end
  end

  // entries past the set stay zero, so that a record holds nothing but its content
  always_comb begin
    pack_delta = '0;
    pack_used  = '0;
    for (int k = 0; k < 16; k++) begin
      if (5'(k) < cur_neg_r) begin
        pack_delta[16*k +: 16] = cur_s0_r[k];
        pack_used[k]           = cur_used0_r[k];
      end else if (6'(k) < 6'(cur_neg_r) + 6'(cur_pos_r)) begin
        pack_delta[16*k +: 16] = cur_s1_r[4'(5'(k) - cur_neg_r)];
        pack_used[k]           = cur_used1_r[4'(5'(k) - cur_neg_r)];
      end
    end
  end

  // one candidate entry of the inter-predicted set per cycle
  always_comb begin
    d_poc   = '0;
    d_use   = 1'b0;
    d_used  = 1'b0;
    d_valid = 1'b0;
    d_to_s1 = 1'b0;
    case (phase_r)
      P_S0_FROM_S1: begin
        d_poc   = 17'($signed(ref_s1_r[4'(j_r)])) + delta_rps_r;
        d_use   = flag_delta_r[ref_neg_r + j_r];
        d_used  = flag_used_r[ref_neg_r + j_r];
        d_valid = j_r < ref_pos_r && d_poc < 0 && d_use;
      end
      P_S0_SELF: begin
        d_poc   = delta_rps_r;
        d_use   = flag_delta_r[ref_total];
        d_used  = flag_used_r[ref_total];
        d_valid = delta_rps_r < 0 && d_use;
      end
      P_S0_FROM_S0: begin
        d_poc   = 17'($signed(ref_s0_r[4'(j_r)])) + delta_rps_r;
        d_use   = flag_delta_r[j_r];
        d_used  = flag_used_r[j_r];
        d_valid = j_r < ref_neg_r && d_poc < 0 && d_use;
      end
      P_S1_FROM_S0: begin
        d_poc   = 17'($signed(ref_s0_r[4'(j_r)])) + delta_rps_r;
        d_use   = flag_delta_r[j_r];
        d_used  = flag_used_r[j_r];
        d_valid = j_r < ref_neg_r && d_poc > 0 && d_use;
        d_to_s1 = 1'b1;
      end
      P_S1_SELF: begin
        d_poc   = delta_rps_r;
        d_use   = flag_delta_r[ref_total];
        d_used  = flag_used_r[ref_total];
        d_valid = delta_rps_r > 0 && d_use;
        d_to_s1 = 1'b1;
      end
      P_S1_FROM_S1: begin
        d_poc   = 17'($signed(ref_s1_r[4'(j_r)])) + delta_rps_r;
        d_use   = flag_delta_r[ref_neg_r + j_r];
        d_used  = flag_used_r[ref_neg_r + j_r];
        d_valid = j_r < ref_pos_r && d_poc > 0 && d_use;
        d_to_s1 = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign s0_next = (cur_neg_r == '0 ? 17'sd0 : 17'($signed(cur_s0_r[4'(cur_neg_r - 5'd1)]))) -
                   17'($signed({1'b0, i_rd_value[15:0]})) - 17'sd1;
  assign s1_next = (cur_pos_r == '0 ? 17'sd0 : 17'($signed(cur_s1_r[4'(cur_pos_r - 5'd1)]))) +
                   17'($signed({1'b0, i_rd_value[15:0]})) + 17'sd1;

  always_comb begin
    state_nxt      = state_r;
    phase_nxt      = phase_r;
    load_only_nxt  = load_only_r;
    ref_idx_nxt    = ref_idx_r;
    sign_nxt       = sign_r;
    delta_rps_nxt  = delta_rps_r;
    j_nxt          = j_r;
    flag_used_nxt  = flag_used_r;
    flag_delta_nxt = flag_delta_r;
    count_word_nxt = count_word_r;
    cur_neg_nxt    = cur_neg_r;
    cur_pos_nxt    = cur_pos_r;
    cur_used0_nxt  = cur_used0_r;
    cur_used1_nxt  = cur_used1_r;
    cur_s0_nxt     = cur_s0_r;
    cur_s1_nxt     = cur_s1_r;
    ref_neg_nxt    = ref_neg_r;
    ref_pos_nxt    = ref_pos_r;
    ref_s0_nxt     = ref_s0_r;
    ref_s1_nxt     = ref_s1_r;
    done_nxt       = 1'b0;
    fail_nxt       = 1'b0;
    detail_nxt     = detail_r;
    o_rd_valid     = 1'b0;
    o_rd_kind      = RD_U;
    o_rd_width     = 6'd1;
    o_ram_en       = 1'b0;
    o_ram_addr     = PS_RAM_AW'(PS_RAM_SPS + SPS_W_RPS_CNT) + PS_RAM_AW'(ref_idx_r[6:3]);

    if (i_commit) begin
      ref_neg_nxt = cur_neg_r;
      ref_pos_nxt = cur_pos_r;
      ref_s0_nxt  = cur_s0_r;
      ref_s1_nxt  = cur_s1_r;
    end

    case (state_r)
      R_IDLE: begin
        j_nxt = '0;
        if (i_start) begin
          cur_neg_nxt   = '0;
          cur_pos_nxt   = '0;
          cur_used0_nxt = '0;
          cur_used1_nxt = '0;
          load_only_nxt = 1'b0;
          ref_idx_nxt   = i_idx - 7'd1;
          state_nxt     = i_idx != '0 ? R_INTER : R_NUM_NEG;
        end else if (i_load_start) begin
          load_only_nxt = 1'b1;
          ref_idx_nxt   = i_idx;
          state_nxt     = R_READ_COUNT;
        end
      end

      R_INTER: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          if (i_rd_value[0]) begin
            state_nxt = i_in_slice ? R_DELTA_IDX : R_SIGN;
          end else begin
            state_nxt = R_NUM_NEG;
          end
        end
      end

      R_DELTA_IDX: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value >= 32'(i_idx)) begin
            fail_nxt   = 1'b1;
            detail_nxt = 8'd1;
            state_nxt  = R_IDLE;
          end else begin
            ref_idx_nxt = i_idx - 7'(i_rd_value) - 7'd1;
            state_nxt   = R_SIGN;
          end
        end
      end

      R_SIGN: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sign_nxt  = i_rd_value[0];
          state_nxt = R_ABS;
        end
      end

      R_ABS: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value > 32'd32767) begin
            fail_nxt   = 1'b1;
            detail_nxt = 8'd2;
            state_nxt  = R_IDLE;
          end else begin
            delta_rps_nxt = sign_r ? -17'($signed({1'b0, i_rd_value[15:0]})) - 17'sd1
                                   : 17'($signed({1'b0, i_rd_value[15:0]})) + 17'sd1;
            state_nxt     = i_in_slice ? R_READ_COUNT : R_FLAG_USED;
          end
        end
      end

      // reference set from the active SPS
      R_READ_COUNT: begin
        o_ram_en       = 1'b1;
        count_word_nxt = {24'd0, 1'b0, ref_idx_r[6:3], ref_idx_r[2:0]};
        state_nxt      = R_READ_DELTA;
      end

      R_READ_DELTA: begin
        o_ram_en       = 1'b1;
        o_ram_addr     = PS_RAM_AW'(PS_RAM_SPS + SPS_W_RPS) + PS_RAM_AW'(ref_idx_r);
        count_word_nxt = unpack_count;
        state_nxt      = R_READ_DONE;
      end

      R_READ_DONE: begin
        if (load_only_r) begin
          cur_neg_nxt   = count_word_r[4:0];
          cur_pos_nxt   = count_word_r[9:5];
          cur_s0_nxt    = unpack_s0;
          cur_s1_nxt    = unpack_s1;
          cur_used0_nxt = unpack_used0;
          cur_used1_nxt = unpack_used1;
          state_nxt     = R_FINISH;
        end else begin
          ref_neg_nxt = count_word_r[4:0];
          ref_pos_nxt = count_word_r[9:5];
          ref_s0_nxt  = unpack_s0;
          ref_s1_nxt  = unpack_s1;
          state_nxt   = R_FLAG_USED;
        end
      end

      R_FLAG_USED: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          flag_used_nxt[j_r]  = i_rd_value[0];
          flag_delta_nxt[j_r] = 1'b1;
          if (!i_rd_value[0]) begin
            state_nxt = R_FLAG_DELTA;
          end else if (j_r == ref_total) begin
            j_nxt     = ref_pos_r - 5'd1;
            phase_nxt = P_S0_FROM_S1;
            cur_neg_nxt = '0;
            state_nxt = R_DERIVE;
          end else begin
            j_nxt = j_r + 5'd1;
          end
        end
      end

      R_FLAG_DELTA: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          flag_delta_nxt[j_r] = i_rd_value[0];
          if (j_r == ref_total) begin
            j_nxt       = ref_pos_r - 5'd1;
            phase_nxt   = P_S0_FROM_S1;
            cur_neg_nxt = '0;
            state_nxt   = R_DERIVE;
          end else begin
            j_nxt     = j_r + 5'd1;
            state_nxt = R_FLAG_USED;
          end
        end
      end

      R_DERIVE: begin
        if (d_valid) begin
          if (cur_neg_r + cur_pos_r == 5'd16 || d_poc > 17'sd32767 || d_poc < -17'sd32768) begin
            fail_nxt   = 1'b1;
            detail_nxt = 8'd3;
            state_nxt  = R_IDLE;
          end else if (d_to_s1) begin
            cur_s1_nxt[4'(cur_pos_r)]    = d_poc[15:0];
            cur_used1_nxt[4'(cur_pos_r)] = d_used;
            cur_pos_nxt                  = cur_pos_r + 5'd1;
          end else begin
            cur_s0_nxt[4'(cur_neg_r)]    = d_poc[15:0];
            cur_used0_nxt[4'(cur_neg_r)] = d_used;
            cur_neg_nxt                  = cur_neg_r + 5'd1;
          end
        end
        case (phase_r)
          P_S0_FROM_S1: begin
            j_nxt = j_r - 5'd1;
            if (j_r == '0 || j_r == 5'd31) begin
              phase_nxt = P_S0_SELF;
            end
          end
          P_S0_SELF: begin
            j_nxt     = '0;
            phase_nxt = P_S0_FROM_S0;
          end
          P_S0_FROM_S0: begin
            j_nxt = j_r + 5'd1;
            if (j_r + 5'd1 >= ref_neg_r) begin
              j_nxt     = ref_neg_r - 5'd1;
              phase_nxt = P_S1_FROM_S0;
            end
          end
          P_S1_FROM_S0: begin
            j_nxt = j_r - 5'd1;
            if (j_r == '0 || j_r == 5'd31) begin
              phase_nxt = P_S1_SELF;
            end
          end
          P_S1_SELF: begin
            j_nxt     = '0;
            phase_nxt = P_S1_FROM_S1;
          end
          P_S1_FROM_S1: begin
            j_nxt = j_r + 5'd1;
            if (j_r + 5'd1 >= ref_pos_r) begin
              phase_nxt = P_END;
            end
          end
          default: begin
            state_nxt = R_FINISH;
          end
        endcase
      end

      R_NUM_NEG: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value > 32'(i_max_dec_minus1)) begin
            fail_nxt   = 1'b1;
            detail_nxt = 8'd4;
            state_nxt  = R_IDLE;
          end else begin
            j_nxt       = 5'(i_rd_value);
            state_nxt   = R_NUM_POS;
          end
        end
      end

      R_NUM_POS: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value + 32'(j_r) > 32'(i_max_dec_minus1)) begin
            fail_nxt   = 1'b1;
            detail_nxt = 8'd5;
            state_nxt  = R_IDLE;
          end else begin
            ref_idx_nxt = {2'b0, j_r};
            j_nxt       = 5'(i_rd_value);
            if (j_r != '0) begin
              state_nxt = R_S0_DELTA;
            end else if (i_rd_value != '0) begin
              state_nxt = R_S1_DELTA;
            end else begin
              state_nxt = R_FINISH;
            end
          end
        end
      end

      // ref_idx_r holds the S0 count and j_r the S1 count while the deltas are read
      R_S0_DELTA, R_S1_DELTA: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value > 32'd32767 ||
              (state_r == R_S0_DELTA && s0_next < -17'sd32768) ||
              (state_r == R_S1_DELTA && s1_next > 17'sd32767)) begin
            fail_nxt   = 1'b1;
            detail_nxt = 8'd6;
            state_nxt  = R_IDLE;
          end else if (state_r == R_S0_DELTA) begin
            cur_s0_nxt[4'(cur_neg_r)] = s0_next[15:0];
            state_nxt = R_S0_USED;
          end else begin
            cur_s1_nxt[4'(cur_pos_r)] = s1_next[15:0];
            state_nxt = R_S1_USED;
          end
        end
      end

      R_S0_USED: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          cur_used0_nxt[4'(cur_neg_r)] = i_rd_value[0];
          cur_neg_nxt = cur_neg_r + 5'd1;
          if (cur_neg_r + 5'd1 != ref_idx_r[4:0]) begin
            state_nxt = R_S0_DELTA;
          end else if (j_r != '0) begin
            state_nxt = R_S1_DELTA;
          end else begin
            state_nxt = R_FINISH;
          end
        end
      end

      R_S1_USED: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          cur_used1_nxt[4'(cur_pos_r)] = i_rd_value[0];
          cur_pos_nxt = cur_pos_r + 5'd1;
          state_nxt   = cur_pos_r + 5'd1 != j_r ? R_S1_DELTA : R_FINISH;
        end
      end

      R_FINISH: begin
        done_nxt  = 1'b1;
        state_nxt = R_IDLE;
      end

      default: begin
        state_nxt = R_IDLE;
      end
    endcase

    // a set cut short by its NAL unit must stop reading, or the next NAL unit is read as its rest
    if (i_abort) begin
      state_nxt = R_IDLE;
      done_nxt  = 1'b0;
      fail_nxt  = 1'b0;
    end
  end

  assign o_done        = done_r;
  assign o_fail        = fail_r;
  assign o_fail_detail = detail_r;
  assign o_busy        = state_r != R_IDLE;
  assign o_num_neg     = cur_neg_r;
  assign o_num_pos     = cur_pos_r;
  assign o_used_s0     = cur_used0_r;
  assign o_used_s1     = cur_used1_r;
  assign o_s0          = cur_s0_r;
  assign o_s1          = cur_s1_r;
  assign o_count_word  = {6'd0, pack_used, cur_pos_r, cur_neg_r};
  assign o_delta_word  = pack_delta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= R_IDLE;
      phase_r     <= P_S0_FROM_S1;
      load_only_r <= 1'b0;
      j_r         <= '0;
      cur_neg_r   <= '0;
      cur_pos_r   <= '0;
      ref_neg_r   <= '0;
      ref_pos_r   <= '0;
      done_r      <= 1'b0;
      fail_r      <= 1'b0;
      detail_r    <= '0;
      ref_idx_r   <= '0;
    end else begin
      state_r     <= state_nxt;
      phase_r     <= phase_nxt;
      load_only_r <= load_only_nxt;
      j_r         <= j_nxt;
      cur_neg_r   <= cur_neg_nxt;
      cur_pos_r   <= cur_pos_nxt;
      ref_neg_r   <= ref_neg_nxt;
      ref_pos_r   <= ref_pos_nxt;
      done_r      <= done_nxt;
      fail_r      <= fail_nxt;
      detail_r    <= detail_nxt;
      ref_idx_r   <= ref_idx_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sign_r       <= sign_nxt;
    delta_rps_r  <= delta_rps_nxt;
    flag_used_r  <= flag_used_nxt;
    flag_delta_r <= flag_delta_nxt;
    count_word_r <= count_word_nxt;
    cur_used0_r  <= cur_used0_nxt;
    cur_used1_r  <= cur_used1_nxt;
    cur_s0_r     <= cur_s0_nxt;
    cur_s1_r     <= cur_s1_nxt;
    ref_s0_r     <= ref_s0_nxt;
    ref_s1_r     <= ref_s1_nxt;
  end

`ifndef SYNTHESIS
  property p_set_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) cur_neg_r + cur_pos_r <= 5'd16;
  endproperty
  assert property (p_set_bounded);

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) (i_start || i_load_start) |-> state_r == R_IDLE;
  endproperty
  assert property (p_start_idle);
`endif

endmodule
