module nv_hdr_sps_tail
  import nv_pkg::*;
  import nv_hdr_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_clear,
  input  logic                     i_start,
  input  logic                     i_abort,
  // the record with the fields read before, and with those read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  sps_rec_t                 i_sps,
  /* verilator lint_on UNUSEDSIGNAL */
  output sps_rec_t                 o_sps,
  output logic                     o_busy,
  output logic                     o_done,
  output logic                     o_fail,
  output err_class_e               o_fail_class,
  output logic [7:0]               o_fail_detail,
  output logic                     o_fail_at_end,
  output logic                     o_at_stop,
  // field reader
  output rd_req_t                  o_rd,
  input  rd_rsp_t                  i_rd,
  // short-term RPS sets
  output logic                     o_rps_start,
  output logic [6:0]               o_rps_idx,
  output logic                     o_rps_commit,
  input  logic                     i_rps_done,
  input  logic                     i_rps_fail,
  input  logic [7:0]               i_rps_fail_detail,
  input  logic [31:0]              i_rps_count_word,
  input  word_t                    i_rps_delta_word,
  // staging words of the record
  output logic                     o_ram_en,
  output logic                     o_ram_we,
  output logic [PS_RAM_AW-1:0]     o_ram_addr,
  output word_t                    o_ram_wdata,
  output logic                     o_psw_start,
  // hrd_parameters( ) of the VUI
  output logic                     o_hrd_start,
  input  logic                     i_hrd_done,
  input  logic                     i_hrd_fail,
  input  logic [7:0]               i_hrd_fail_detail,
  input  rd_req_t                  i_hrd_rd
);

  // codes as in nv_hdr_ps, whose error details they make
  typedef enum logic [6:0] {
    S_IDLE        = 7'd0,
    S_TAIL        = 7'd2,
    S_NUM_RPS     = 7'd35,
    S_RPS         = 7'd36,
    S_RPS_WAIT    = 7'd37,
    S_LT_PRESENT  = 7'd38,
    S_NUM_LT      = 7'd39,
    S_LT_LSB      = 7'd40,
    S_LT_USED     = 7'd41,
    S_TMVP        = 7'd42,
    S_STRONG      = 7'd43,
    S_VUI_PRESENT = 7'd44,
    S_VUI_WAIT    = 7'd45,
    S_EXT         = 7'd46,
    S_EXT_FLAGS   = 7'd47,
    S_RANGE_EXT   = 7'd48,
    S_STOP        = 7'd49,
    S_DERIVE      = 7'd50,
    S_DERIVE_SIZE = 7'd51,
    S_STAGE_MAIN  = 7'd52,
    S_FLUSH_COUNT = 7'd53,
    S_FLUSH_LT    = 7'd54,
    S_EXT_7BITS   = 7'd55,
    S_EXT_END     = 7'd62
  } tail_state_e;

  tail_state_e             state_r;
  tail_state_e             state_nxt;
  // only the fields set here are kept from this record, the others come from i_sps
  /* verilator lint_off UNUSEDSIGNAL */
  sps_rec_t                own_r;
  /* verilator lint_on UNUSEDSIGNAL */
  sps_rec_t                sps_r;
  sps_rec_t                sps_nxt;
  logic [6:0]              count_r;
  logic [6:0]              count_nxt;
  logic [15:0]             conf_r;
  logic [15:0]             conf_nxt;
  word_t                   acc_r;
  logic                    acc_clear;
  logic                    acc_put;
  logic [2:0]              acc_slot;
  logic [31:0]             acc_value;
  logic [3:0]              acc_word_r;
  logic [3:0]              acc_word_nxt;
  logic [2:0]              write_step_r;
  logic [2:0]              write_step_nxt;
  logic                    ext_other_r;
  logic                    ext_other_nxt;
  logic                    range_r;
  logic                    range_nxt;
  logic [31:0]             digest_r;
  logic [31:0]             fold_value_r;
  logic                    fold_valid_r;
  logic                    fold_state;
  logic                    fail;
  err_class_e              fail_class;
  logic                    done;
  logic                    vui_start;
  logic                    vui_done;
  logic                    vui_fail;
  logic [7:0]              vui_fail_detail;
  rd_req_t                 vui_rd;
  logic                    vui_hrd_start;
  logic [2:0]              log2_ctb;
  logic [15:0]             width_ctbs_calc;
  logic [15:0]             height_ctbs_calc;
  logic [15:0]             size_minus1;
  logic [4:0]              addr_bits;

  always_comb begin
    sps_r                        = i_sps;
    sps_r.num_st_rps             = own_r.num_st_rps;
    sps_r.long_term_present      = own_r.long_term_present;
    sps_r.num_lt_sps             = own_r.num_lt_sps;
    sps_r.temporal_mvp_enabled   = own_r.temporal_mvp_enabled;
    sps_r.strong_intra_smoothing = own_r.strong_intra_smoothing;
    sps_r.width_ctbs             = own_r.width_ctbs;
    sps_r.height_ctbs            = own_r.height_ctbs;
    sps_r.size_ctbs              = own_r.size_ctbs;
    sps_r.addr_bits              = own_r.addr_bits;
  end

  assign log2_ctb = sps_r.log2_ctb;

  // CTB counts and slice address width
  assign width_ctbs_calc  = (16'(sps_r.width) + (16'd1 << log2_ctb) - 16'd1) >> log2_ctb;
  assign height_ctbs_calc = (16'(sps_r.height) + (16'd1 << log2_ctb) - 16'd1) >> log2_ctb;
  assign size_minus1      = sps_r.size_ctbs - 16'd1;
  always_comb begin
    addr_bits = '0;
    for (int b = 0; b < 16; b++) begin
      if (size_minus1[b]) begin
        addr_bits = 5'(b + 1);
      end
    end
  end

  // record word accumulator for RPS counts and long-term entries
  always_ff @(posedge i_clk) begin
    if (acc_clear) begin
      acc_r <= '0;
    end else if (acc_put) begin
      acc_r[32*acc_slot +: 32] <= acc_value;
    end
  end

  // CRC-32 of the element values from vui_parameters_present_flag to the range extension, kept in word 1 of the
  // record: the record CRC then sees a VUI or extension flag that changes, although neither is stored
  localparam logic [31:0] CRC_POLY = 32'h04c1_1db7;

  function automatic logic [31:0] crc_fold(input logic [31:0] crc, input logic [31:0] value);
    logic [31:0] c;
    c = crc;
    for (int i = 31; i >= 0; i--) begin
      c = {c[30:0], 1'b0} ^ ((c[31] ^ value[i]) ? CRC_POLY : 32'h0);
    end
    return c;
  endfunction

  assign fold_state = state_r == S_VUI_PRESENT || state_r == S_VUI_WAIT || state_r == S_EXT ||
                      state_r == S_EXT_FLAGS || state_r == S_EXT_7BITS || state_r == S_RANGE_EXT;

  // the value is folded from a register, to keep the XOR network off the field reader's path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= 1'b0;
    end else begin
      fold_valid_r <= i_rd.done && fold_state;
    end
  end

  always_ff @(posedge i_clk) begin
    fold_value_r <= i_rd.value;
    if (i_start) begin
      digest_r <= '1;
    end else if (fold_valid_r) begin
      digest_r <= crc_fold(digest_r, fold_value_r);
    end
  end

  always_comb begin
    state_nxt      = state_r;
    sps_nxt        = sps_r;
    count_nxt      = count_r;
    conf_nxt       = conf_r;
    acc_word_nxt   = acc_word_r;
    write_step_nxt = write_step_r;
    ext_other_nxt  = ext_other_r;
    range_nxt      = range_r;
    done           = 1'b0;
    fail           = 1'b0;
    fail_class     = ERR_SYNTAX_RANGE;
    o_hrd_start    = 1'b0;
    vui_start      = 1'b0;
    o_rd     = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};
    o_rps_start    = 1'b0;
    o_rps_commit   = 1'b0;
    o_ram_en       = 1'b0;
    o_ram_we       = 1'b0;
    o_ram_addr     = '0;
    o_ram_wdata    = '0;
    o_psw_start    = 1'b0;
    acc_clear      = 1'b0;
    acc_put        = 1'b0;
    acc_slot       = count_r[2:0];
    acc_value      = '0;

    if (i_clear) begin
      sps_nxt = '0;
    end

    case (state_r)
      S_IDLE: begin
        if (i_start) begin
          state_nxt = S_NUM_RPS;
        end
      end

      // rbsp_alignment_zero_bits and the end of the NAL unit
      S_TAIL: begin
        if (i_rd.tail_ok) begin
          state_nxt = S_DERIVE;
        end else if (i_rd.tail_bad) begin
          fail       = 1'b1;
          fail_class = ERR_RBSP_LEFTOVER;
        end
      end

      S_NUM_RPS: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd64;
          sps_nxt.num_st_rps = i_rd.value[6:0];
          count_nxt    = '0;
          acc_word_nxt = '0;
          acc_clear    = 1'b1;
          state_nxt    = S_RPS;
        end
      end
      S_RPS: begin
        if (count_r == sps_r.num_st_rps) begin
          state_nxt = S_FLUSH_COUNT;
        end else begin
          o_rps_start = 1'b1;
          state_nxt   = S_RPS_WAIT;
        end
      end
      // one delta word per set, eight count entries per word
      S_RPS_WAIT: begin
        if (i_rps_fail) begin
          fail = 1'b1;
        end else if (i_rps_done) begin
          o_rps_commit = 1'b1;
          o_ram_en     = 1'b1;
          o_ram_we     = 1'b1;
          o_ram_addr   = PS_RAM_AW'(PS_RAM_STAGE + SPS_W_RPS) + PS_RAM_AW'(count_r);
          o_ram_wdata  = i_rps_delta_word;
          acc_put      = 1'b1;
          acc_value    = i_rps_count_word;
          count_nxt    = count_r + 7'd1;
          state_nxt    = count_r[2:0] == 3'd7 ? S_FLUSH_COUNT : S_RPS;
        end
      end
      S_FLUSH_COUNT: begin
        o_ram_en     = 1'b1;
        o_ram_we     = 1'b1;
        o_ram_addr   = PS_RAM_AW'(PS_RAM_STAGE + SPS_W_RPS_CNT) + PS_RAM_AW'(acc_word_r);
        o_ram_wdata  = acc_r;
        acc_clear    = 1'b1;
        acc_word_nxt = acc_word_r + 4'd1;
        if (acc_word_r == 4'd7) begin
          acc_word_nxt = '0;
          state_nxt    = S_LT_PRESENT;
        end else if (count_r < sps_r.num_st_rps) begin
          state_nxt = S_RPS;
        end
      end
      S_LT_PRESENT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          sps_nxt.long_term_present = i_rd.value[0];
          count_nxt = '0;
          state_nxt = i_rd.value[0] ? S_NUM_LT : S_FLUSH_LT;
        end
      end
      S_NUM_LT: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd32;
          sps_nxt.num_lt_sps = i_rd.value[5:0];
          state_nxt = i_rd.value == '0 ? S_FLUSH_LT : S_LT_LSB;
        end
      end
      S_LT_LSB: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'(sps_r.log2_max_poc_lsb);
        if (i_rd.done) begin
          conf_nxt  = i_rd.value[15:0];
          state_nxt = S_LT_USED;
        end
      end
      S_LT_USED: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          acc_put   = 1'b1;
          acc_value = {15'd0, i_rd.value[0], conf_r};
          count_nxt = count_r + 7'd1;
          if (count_r[2:0] == 3'd7 || count_r + 7'd1 == 7'(sps_r.num_lt_sps)) begin
            state_nxt = S_FLUSH_LT;
          end else begin
            state_nxt = S_LT_LSB;
          end
        end
      end
      S_FLUSH_LT: begin
        o_ram_en     = 1'b1;
        o_ram_we     = 1'b1;
        o_ram_addr   = PS_RAM_AW'(PS_RAM_STAGE + SPS_W_LT) + PS_RAM_AW'(acc_word_r);
        o_ram_wdata  = acc_r;
        acc_clear    = 1'b1;
        acc_word_nxt = acc_word_r + 4'd1;
        if (acc_word_r == 4'd3) begin
          state_nxt = S_TMVP;
        end else if (count_r < 7'(sps_r.num_lt_sps)) begin
          state_nxt = S_LT_LSB;
        end
      end
      S_TMVP, S_STRONG, S_VUI_PRESENT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          case (state_r)
            S_TMVP: begin
              sps_nxt.temporal_mvp_enabled = i_rd.value[0];
              state_nxt = S_STRONG;
            end
            S_STRONG: begin
              sps_nxt.strong_intra_smoothing = i_rd.value[0];
              state_nxt = S_VUI_PRESENT;
            end
            default: begin
              vui_start = i_rd.value[0];
              state_nxt = i_rd.value[0] ? S_VUI_WAIT : S_EXT;
            end
          endcase
        end
      end

      // vui_parameters( ) and its hrd_parameters( ) in their own parsers, checked and dropped
      S_VUI_WAIT: begin
        o_rd.valid = i_hrd_rd.valid ? 1'b1 : vui_rd.valid;
        o_rd.kind  = i_hrd_rd.valid ? i_hrd_rd.kind : vui_rd.kind;
        o_rd.width = i_hrd_rd.valid ? i_hrd_rd.width : vui_rd.width;
        o_rd.cont  = i_hrd_rd.valid ? i_hrd_rd.cont : vui_rd.cont;
        o_hrd_start  = vui_hrd_start;
        if (vui_fail || i_hrd_fail) begin
          fail = 1'b1;
        end else if (vui_done) begin
          state_nxt = S_EXT;
        end
      end

      // range extension tools are refused, and of other extensions only a 1 bit after the flags is required
      S_EXT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          ext_other_nxt = 1'b0;
          state_nxt     = i_rd.value[0] ? S_EXT_FLAGS : S_STOP;
        end
      end
      // sps_range_extension_flag, the seven flags after it as one element, and the nine tool flags one a cycle,
      // so that a unit ending among them is TRUNCATED at the element it ends in and the first tool set is refused
      S_EXT_FLAGS: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          range_nxt = i_rd.value[0];
          state_nxt = S_EXT_7BITS;
        end
      end
      S_EXT_7BITS: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd7;
        if (i_rd.done) begin
          ext_other_nxt = i_rd.value[6:0] != '0;
          count_nxt     = '0;
          state_nxt     = range_r ? S_RANGE_EXT : (i_rd.value[6:0] != '0 ? S_EXT_END : S_STOP);
        end
      end
      S_RANGE_EXT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          if (i_rd.value[0]) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd8) begin
            state_nxt = ext_other_r ? S_EXT_END : S_STOP;
          end
        end
      end
      S_EXT_END: begin
        if (i_rd.tail_ok) begin
          fail       = 1'b1;
          fail_class = ERR_RBSP_LEFTOVER;
        end else if (i_rd.tail_bad) begin
          state_nxt = S_DERIVE;
        end
      end
      S_STOP: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          fail       = !i_rd.value[0];
          fail_class = ERR_RBSP_LEFTOVER;
          state_nxt = S_TAIL;
        end
      end
      S_DERIVE: begin
        sps_nxt.width_ctbs  = width_ctbs_calc[CTB_X_W-1:0];
        sps_nxt.height_ctbs = height_ctbs_calc[CTB_Y_W-1:0];
        sps_nxt.size_ctbs   = width_ctbs_calc * height_ctbs_calc;
        if ((16'(sps_r.width) & ((16'd1 << sps_r.log2_min_cb) - 16'd1)) != '0 ||
            (16'(sps_r.height) & ((16'd1 << sps_r.log2_min_cb) - 16'd1)) != '0 ||
            32'(sps_r.conf_left) + 32'(sps_r.conf_right) >= 32'(sps_r.width) ||
            32'(sps_r.conf_top) + 32'(sps_r.conf_bottom) >= 32'(sps_r.height)) begin
          fail = 1'b1;
        end else if (width_ctbs_calc >= 16'd1 << CTB_X_W || height_ctbs_calc >= 16'd1 << CTB_Y_W) begin
          fail       = 1'b1;
          fail_class = ERR_UNSUPPORTED;
        end
        state_nxt = S_DERIVE_SIZE;
      end
      S_DERIVE_SIZE: begin
        sps_nxt.addr_bits = addr_bits;
        write_step_nxt    = '0;
        state_nxt         = S_STAGE_MAIN;
      end
      S_STAGE_MAIN: begin
        o_ram_en    = 1'b1;
        o_ram_we    = 1'b1;
        o_ram_addr  = PS_RAM_AW'(PS_RAM_STAGE) + PS_RAM_AW'(write_step_r[0]);
        o_ram_wdata = write_step_r[0] ? word_t'(digest_r) : word_t'(sps_r);
        write_step_nxt = write_step_r + 3'd1;
        if (write_step_r[0]) begin
          write_step_nxt = '0;
          o_psw_start    = 1'b1;
          done           = 1'b1;
          state_nxt      = S_IDLE;
        end
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = S_IDLE;
    end
  end

  assign o_sps         = sps_r;
  assign o_busy        = state_r != S_IDLE;
  assign o_done        = done;
  assign o_fail        = fail && state_r != S_IDLE;
  assign o_fail_class  = fail_class;
  assign o_fail_at_end = state_r == S_EXT_END;
  assign o_at_stop     = state_r == S_STOP;
  assign o_fail_detail = state_r == S_RPS_WAIT ? i_rps_fail_detail :
                         i_hrd_fail ? i_hrd_fail_detail :
                         state_r == S_VUI_WAIT ? vui_fail_detail :
                         8'(state_r);
  assign o_rps_idx     = count_r;

  nv_hdr_vui u_vui (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(vui_start),
    .i_abort(i_abort),
    .o_busy(),
    .o_done(vui_done),
    .o_hrd_start(vui_hrd_start),
    .i_hrd_done(i_hrd_done),
    .o_fail(vui_fail),
    .o_fail_detail(vui_fail_detail),
    .o_rd(vui_rd),
    .i_rd(i_rd)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      count_r      <= '0;
      write_step_r <= '0;
      acc_word_r   <= '0;
    end else begin
      state_r      <= state_nxt;
      count_r      <= count_nxt;
      write_step_r <= write_step_nxt;
      acc_word_r   <= acc_word_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    own_r       <= sps_nxt;
    ext_other_r <= ext_other_nxt;
    range_r     <= range_nxt;
    conf_r      <= conf_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE;
  endproperty
  assert property (p_start_idle);

  // the write starts with the last staged word
  property p_write_after_stage;
    @(posedge i_clk) disable iff (!i_rst_n) o_psw_start |-> state_r == S_STAGE_MAIN && o_ram_we;
  endproperty
  assert property (p_write_after_stage);

  // the main fields fill word 0 only, and the digest is complete when word 1 is staged
  initial begin
    if ($bits(sps_rec_t) > WORD_W) begin
      $error("sps_rec_t does not fit in word 0 of the record");
    end
  end

  property p_digest_settled;
    @(posedge i_clk) disable iff (!i_rst_n) o_psw_start |-> !fold_valid_r;
  endproperty
  assert property (p_digest_settled);

  property p_vui_owned;
    @(posedge i_clk) disable iff (!i_rst_n) vui_rd.valid |-> state_r == S_VUI_WAIT;
  endproperty
  assert property (p_vui_owned);
`endif

endmodule
