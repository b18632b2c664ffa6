module nv_hdr_ps
  import nv_pkg::*;
  import nv_hdr_pkg::*;
#(
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH  = 10
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_start,
  input  logic [5:0]               i_nal_type,
  input  logic                     i_abort,
  input  addr_t                    i_context_base,
  input  logic [15:0]              i_max_width,
  input  logic [15:0]              i_max_height,
  output logic                     o_busy,
  output logic                     o_done,
  output logic                     o_ok,
  output logic [5:0]               o_id,
  output logic                     o_fail,
  output err_class_e               o_fail_class,
  output logic [7:0]               o_fail_detail,
  // field reader
  output logic                     o_rd_valid,
  output rd_kind_e                 o_rd_kind,
  output logic [5:0]               o_rd_width,
  input  logic                     i_rd_done,
  input  logic [31:0]              i_rd_value,
  input  logic                     i_tail_ok,
  input  logic                     i_tail_bad,
  // short-term RPS sets of an SPS
  output logic                     o_rps_start,
  output logic [6:0]               o_rps_idx,
  output logic [3:0]               o_rps_max_dec_minus1,
  output logic                     o_rps_commit,
  input  logic                     i_rps_done,
  input  logic                     i_rps_fail,
  input  logic [7:0]               i_rps_fail_detail,
  input  logic [31:0]              i_rps_count_word,
  input  word_t                    i_rps_delta_word,
  // parameter-set RAM
  output logic                     o_ram_en,
  output logic                     o_ram_we,
  output logic [PS_RAM_AW-1:0]     o_ram_addr,
  output word_t                    o_ram_wdata,
  input  word_t                    i_ram_rdata,
  // record write
  output logic                     o_wr_start,
  output addr_t                    o_wr_addr,
  output logic [6:0]               o_wr_words,
  output logic [PS_RAM_AW-1:0]     o_wr_ram_base,
  input  logic                     i_mem_done,
  input  logic                     i_mem_error
);

  localparam logic [5:0] NAL_VPS = 6'd32;
  localparam logic [5:0] NAL_SPS = 6'd33;

  typedef enum logic [6:0] {
    PS_IDLE,
    V_WAIT, S_TAIL,
    S_VPS, S_SUB, S_NEST, S_PTL, S_ID, S_CHROMA, S_WIDTH, S_HEIGHT, S_CONF_FLAG, S_CONF,
    S_BD_LUMA, S_BD_CHROMA, S_POC_LSB, S_ORDER_FLAG, S_DEC_BUF, S_REORDER, S_LATENCY,
    S_MIN_CB, S_DIFF_CB, S_MIN_TB, S_DIFF_TB, S_TH_INTER, S_TH_INTRA, S_SCALING_EN, S_SCALING_PRESENT,
    S_AMP, S_SAO, S_PCM, S_PCM_BD, S_PCM_MIN, S_PCM_DIFF, S_PCM_LF, S_NUM_RPS, S_RPS, S_RPS_WAIT,
    S_LT_PRESENT, S_NUM_LT, S_LT_LSB, S_LT_USED, S_TMVP, S_STRONG, S_VUI_PRESENT,
    S_VUI_WAIT,
    S_EXT, S_EXT_FLAGS, S_RANGE_EXT, S_STOP, S_DERIVE, S_DERIVE_SIZE, S_STAGE_MAIN, S_FLUSH_COUNT, S_FLUSH_LT,
    P_WAIT, P_STAGE,
    S_SCALING_WAIT,
    W_RUN,
    PS_FINISH
  } ps_state_e;

  ps_state_e               state_r;
  ps_state_e               state_nxt;
  logic                    is_sps_r;
  logic                    is_sps_nxt;
  sps_rec_t                sps_r;
  sps_rec_t                sps_nxt;
  pps_rec_t                pps;
  logic [MAX_TILE_COLS-1:0][7:0] col_w;
  logic [MAX_TILE_ROWS-1:0][7:0] row_h;
  logic                    pps_start;
  logic                    pps_done;
  logic                    pps_fail;
  err_class_e              pps_fail_class;
  logic [7:0]              pps_fail_detail;
  logic                    pps_rd_valid;
  rd_kind_e                pps_rd_kind;
  logic [5:0]              pps_rd_width;
  logic                    pps_scaling_start;
  logic [5:0]              id_r;
  logic [5:0]              id_nxt;
  logic [2:0]              sub_layers_r;
  logic [2:0]              sub_layers_nxt;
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
  logic                    done_r;
  logic                    done_nxt;
  logic                    ok_r;
  logic                    ok_nxt;
  logic                    ext_other_r;
  logic                    ext_other_nxt;
  logic                    hrd_start;
  logic                    vps_start;
  logic                    vps_done;
  logic [3:0]              vps_id;
  logic                    vps_fail;
  err_class_e              vps_fail_class;
  logic [7:0]              vps_fail_detail;
  logic                    vps_rd_valid;
  rd_kind_e                vps_rd_kind;
  logic [5:0]              vps_rd_width;
  logic [2:0]              vps_sub_layers;
  logic                    vps_ptl_start;
  logic                    vps_hrd_start;
  logic                    vps_hrd_common;
  logic                    ptl_start;
  logic                    ptl_done;
  logic                    ptl_profile_ok;
  logic                    ptl_fail;
  logic [7:0]              ptl_fail_detail;
  logic                    ptl_rd_valid;
  rd_kind_e                ptl_rd_kind;
  logic [5:0]              ptl_rd_width;
  logic                    hrd_done;
  logic                    hrd_fail;
  logic [7:0]              hrd_fail_detail;
  logic                    hrd_rd_valid;
  rd_kind_e                hrd_rd_kind;
  logic [5:0]              hrd_rd_width;
  logic                    vui_hrd_start;

  logic                    fail;
  logic                    scaling_start;
  logic                    vui_start;
  logic                    vui_done;
  logic                    vui_fail;
  logic [7:0]              vui_fail_detail;
  logic                    vui_rd_valid;
  rd_kind_e                vui_rd_kind;
  logic [5:0]              vui_rd_width;
  logic                    scaling_default;
  logic                    scaling_done;
  logic                    scaling_fail;
  logic [7:0]              scaling_fail_detail;
  logic                    scaling_rd_valid;
  rd_kind_e                scaling_rd_kind;
  logic [5:0]              scaling_rd_width;
  logic                    scaling_ram_en;
  logic                    scaling_ram_we;
  logic [PS_RAM_AW-1:0]    scaling_ram_addr;
  word_t                   scaling_ram_wdata;
  err_class_e              fail_class;
  logic [PS_RAM_AW-1:0]    stage_scaling;
  logic [2:0]              log2_ctb;
  logic [2:0]              max_tb_limit;
  logic [15:0]             width_ctbs_calc;
  logic [15:0]             height_ctbs_calc;
  logic [15:0]             size_minus1;
  logic [4:0]              addr_bits;
  addr_t                   slot_base;
  logic                    psw_start;
  logic                    psw_done;
  logic                    psw_ok;

  assign stage_scaling = PS_RAM_AW'(PS_RAM_STAGE) + (is_sps_r ? PS_RAM_AW'(SPS_W_SCALING) : PS_RAM_AW'(PPS_W_SCALING));
  assign log2_ctb      = sps_r.log2_ctb;
  assign max_tb_limit  = log2_ctb < 3'd5 ? log2_ctb : 3'd5;
  assign slot_base     = is_sps_r ? i_context_base + ADDR_W'({id_r[3:0], 12'd0})
                                  : i_context_base + ADDR_W'(PPS_AREA_BASE) + ADDR_W'({id_r, 11'd0});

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

  always_comb begin
    state_nxt           = state_r;
    is_sps_nxt          = is_sps_r;
    sps_nxt             = sps_r;
    pps_start           = 1'b0;
    id_nxt              = id_r;
    sub_layers_nxt      = sub_layers_r;
    count_nxt           = count_r;
    conf_nxt            = conf_r;
    acc_word_nxt        = acc_word_r;
    write_step_nxt      = write_step_r;
    done_nxt            = 1'b0;
    ok_nxt              = ok_r;
    ext_other_nxt       = ext_other_r;
    hrd_start           = vps_hrd_start;
    vps_start           = 1'b0;
    ptl_start           = vps_ptl_start;
    fail                = 1'b0;
    scaling_start       = 1'b0;
    vui_start           = 1'b0;
    scaling_default     = 1'b0;
    fail_class          = ERR_SYNTAX_RANGE;
    o_rd_valid          = 1'b0;
    o_rd_kind           = RD_U;
    o_rd_width          = 6'd1;
    o_rps_start         = 1'b0;
    o_rps_commit        = 1'b0;
    o_ram_en            = 1'b0;
    o_ram_we            = 1'b0;
    o_ram_addr          = '0;
    o_ram_wdata         = '0;
    psw_start           = 1'b0;
    acc_clear           = 1'b0;
    acc_put             = 1'b0;
    acc_slot            = count_r[2:0];
    acc_value           = '0;

    case (state_r)
      PS_IDLE: begin
        if (i_start) begin
          is_sps_nxt  = i_nal_type == NAL_SPS;
          sps_nxt     = '0;
          ok_nxt      = 1'b0;
          acc_clear   = 1'b1;
          pps_start   = i_nal_type != NAL_VPS && i_nal_type != NAL_SPS;
          vps_start   = i_nal_type == NAL_VPS;
          state_nxt   = i_nal_type == NAL_VPS ? V_WAIT : i_nal_type == NAL_SPS ? S_VPS : P_WAIT;
        end
      end

      // video parameter set in its own parser, with profile_tier_level( ) and hrd_parameters( ) here
      V_WAIT: begin
        o_rd_valid = hrd_rd_valid | ptl_rd_valid | vps_rd_valid;
        o_rd_kind  = hrd_rd_valid ? hrd_rd_kind : ptl_rd_valid ? ptl_rd_kind : vps_rd_kind;
        o_rd_width = hrd_rd_valid ? hrd_rd_width : ptl_rd_valid ? ptl_rd_width : vps_rd_width;
        if (vps_fail) begin
          fail       = 1'b1;
          fail_class = vps_fail_class;
        end else if (ptl_fail || hrd_fail) begin
          fail = 1'b1;
        end else if (vps_done) begin
          id_nxt    = 6'(vps_id);
          ok_nxt    = 1'b1;
          state_nxt = PS_FINISH;
        end
      end

      // rbsp_alignment_zero_bits and the end of the NAL unit
      S_TAIL: begin
        if (i_tail_ok) begin
          state_nxt = S_DERIVE;
        end else if (i_tail_bad) begin
          fail       = 1'b1;
          fail_class = ERR_RBSP_LEFTOVER;
        end
      end

      // sequence parameter set
      S_VPS: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'd4;
        if (i_rd_done) begin
          sps_nxt.vps_id = i_rd_value[3:0];
          state_nxt      = S_SUB;
        end
      end
      S_SUB: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'd3;
        if (i_rd_done) begin
          fail                          = i_rd_value > 32'd6;
          sps_nxt.max_sub_layers_minus1 = i_rd_value[2:0];
          sub_layers_nxt                = i_rd_value[2:0];
          state_nxt                     = S_NEST;
        end
      end
      S_NEST: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          ptl_start = 1'b1;
          state_nxt = S_PTL;
        end
      end
      S_PTL: begin
        o_rd_valid = ptl_rd_valid;
        o_rd_kind  = ptl_rd_kind;
        o_rd_width = ptl_rd_width;
        if (ptl_fail) begin
          fail = 1'b1;
        end else if (ptl_done) begin
          state_nxt = S_ID;
        end
      end
      S_ID: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (!ptl_profile_ok) begin
          o_rd_valid = 1'b0;
          fail       = 1'b1;
          fail_class = ERR_UNSUPPORTED;
        end else if (i_rd_done) begin
          fail           = i_rd_value > 32'd15;
          sps_nxt.sps_id = i_rd_value[3:0];
          id_nxt         = 6'(i_rd_value[3:0]);
          state_nxt      = S_CHROMA;
        end
      end
      S_CHROMA: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value > 32'd3) begin
            fail = 1'b1;
          end else if (i_rd_value != 32'd1) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          sps_nxt.chroma_format_idc = i_rd_value[1:0];
          state_nxt                 = S_WIDTH;
        end
      end
      S_WIDTH, S_HEIGHT: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value == '0 || i_rd_value > 32'd16888) begin
            fail = 1'b1;
          end else if (state_r == S_WIDTH &&
                       (i_rd_value > MAX_PIC_WIDTH || i_rd_value > 32'(i_max_width))) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end else if (state_r == S_HEIGHT &&
                       (i_rd_value > MAX_PIC_HEIGHT || i_rd_value > 32'(i_max_height))) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          if (state_r == S_WIDTH) begin
            sps_nxt.width = i_rd_value[12:0];
            state_nxt     = S_HEIGHT;
          end else begin
            sps_nxt.height = i_rd_value[11:0];
            state_nxt      = S_CONF_FLAG;
          end
        end
      end
      S_CONF_FLAG: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          count_nxt = '0;
          state_nxt = i_rd_value[0] ? S_CONF : S_BD_LUMA;
        end
      end
      // offsets in chroma samples, kept in luma samples
      S_CONF: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd4096;
          case (count_r[1:0])
            2'd0:    sps_nxt.conf_left   = 16'({i_rd_value[12:0], 1'b0});
            2'd1:    sps_nxt.conf_right  = 16'({i_rd_value[12:0], 1'b0});
            2'd2:    sps_nxt.conf_top    = 16'({i_rd_value[12:0], 1'b0});
            default: sps_nxt.conf_bottom = 16'({i_rd_value[12:0], 1'b0});
          endcase
          count_nxt = count_r + 7'd1;
          if (count_r == 7'd3) begin
            state_nxt = S_BD_LUMA;
          end
        end
      end
      S_BD_LUMA, S_BD_CHROMA: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value > 32'd8) begin
            fail = 1'b1;
          end else if (i_rd_value + 32'd8 > MAX_BIT_DEPTH) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          if (state_r == S_BD_LUMA) begin
            sps_nxt.bit_depth_luma = 4'(i_rd_value[3:0] + 4'd8);
            state_nxt              = S_BD_CHROMA;
          end else begin
            sps_nxt.bit_depth_chroma = 4'(i_rd_value[3:0] + 4'd8);
            state_nxt                = S_POC_LSB;
          end
        end
      end
      S_POC_LSB: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail                     = i_rd_value > 32'd12;
          sps_nxt.log2_max_poc_lsb = 5'(i_rd_value[3:0] + 4'd4);
          state_nxt                = S_ORDER_FLAG;
        end
      end
      S_ORDER_FLAG: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          count_nxt = i_rd_value[0] ? 7'd0 : 7'(sub_layers_r);
          state_nxt = S_DEC_BUF;
        end
      end
      S_DEC_BUF: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd15 || (count_r != '0 && i_rd_value[3:0] < sps_r.max_dec_pic_buffering_minus1);
          sps_nxt.max_dec_pic_buffering_minus1 = i_rd_value[3:0];
          state_nxt = S_REORDER;
        end
      end
      S_REORDER: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'(sps_r.max_dec_pic_buffering_minus1);
          sps_nxt.max_num_reorder = i_rd_value[3:0];
          state_nxt = S_LATENCY;
        end
      end
      S_LATENCY: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value == 32'hffff_ffff;
          sps_nxt.max_latency_increase_plus1 = i_rd_value;
          count_nxt = count_r + 7'd1;
          state_nxt = count_r == 7'(sub_layers_r) ? S_MIN_CB : S_DEC_BUF;
        end
      end
      S_MIN_CB: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd3;
          sps_nxt.log2_min_cb = 3'(i_rd_value[1:0] + 2'd3);
          state_nxt = S_DIFF_CB;
        end
      end
      S_DIFF_CB: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          if (i_rd_value > 32'd3 || 32'(sps_r.log2_min_cb) + i_rd_value > 32'd6) begin
            fail = 1'b1;
          end else if (32'(sps_r.log2_min_cb) + i_rd_value < 32'd4) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          sps_nxt.log2_ctb = sps_r.log2_min_cb + i_rd_value[2:0];
          state_nxt = S_MIN_TB;
        end
      end
      S_MIN_TB: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd3 || i_rd_value + 32'd2 >= 32'(sps_r.log2_min_cb);
          sps_nxt.log2_min_tb = 3'(i_rd_value[1:0] + 2'd2);
          state_nxt = S_DIFF_TB;
        end
      end
      S_DIFF_TB: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd3 || 32'(sps_r.log2_min_tb) + i_rd_value > 32'(max_tb_limit);
          sps_nxt.log2_max_tb = sps_r.log2_min_tb + i_rd_value[2:0];
          state_nxt = S_TH_INTER;
        end
      end
      S_TH_INTER, S_TH_INTRA: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'(log2_ctb - sps_r.log2_min_tb);
          if (state_r == S_TH_INTER) begin
            sps_nxt.max_th_depth_inter = i_rd_value[2:0];
            state_nxt = S_TH_INTRA;
          end else begin
            sps_nxt.max_th_depth_intra = i_rd_value[2:0];
            state_nxt = S_SCALING_EN;
          end
        end
      end
      S_SCALING_EN: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sps_nxt.scaling_list_enabled = i_rd_value[0];
          state_nxt = i_rd_value[0] ? S_SCALING_PRESENT : S_AMP;
        end
      end
      S_SCALING_PRESENT: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          scaling_start   = 1'b1;
          scaling_default = !i_rd_value[0];
          state_nxt       = S_SCALING_WAIT;
        end
      end
      S_AMP, S_SAO, S_PCM: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          case (state_r)
            S_AMP: begin
              sps_nxt.amp_enabled = i_rd_value[0];
              state_nxt = S_SAO;
            end
            S_SAO: begin
              sps_nxt.sao_enabled = i_rd_value[0];
              state_nxt = S_PCM;
            end
            default: begin
              sps_nxt.pcm_enabled = i_rd_value[0];
              state_nxt = i_rd_value[0] ? S_PCM_BD : S_NUM_RPS;
            end
          endcase
        end
      end
      S_PCM_BD: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'd8;
        if (i_rd_done) begin
          fail = i_rd_value[7:4] >= sps_r.bit_depth_luma || i_rd_value[3:0] >= sps_r.bit_depth_chroma;
          sps_nxt.pcm_bit_depth_luma   = i_rd_value[7:4] + 4'd1;
          sps_nxt.pcm_bit_depth_chroma = i_rd_value[3:0] + 4'd1;
          state_nxt = S_PCM_MIN;
        end
      end
      S_PCM_MIN: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd2 || i_rd_value + 32'd3 > 32'(max_tb_limit) ||
                 i_rd_value + 32'd3 < 32'(sps_r.log2_min_cb);
          sps_nxt.log2_min_pcm = 3'(i_rd_value[1:0] + 2'd3);
          state_nxt = S_PCM_DIFF;
        end
      end
      S_PCM_DIFF: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd2 || 32'(sps_r.log2_min_pcm) + i_rd_value > 32'(max_tb_limit);
          sps_nxt.log2_max_pcm = sps_r.log2_min_pcm + i_rd_value[2:0];
          state_nxt = S_PCM_LF;
        end
      end
      S_PCM_LF: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sps_nxt.pcm_loop_filter_disabled = i_rd_value[0];
          state_nxt = S_NUM_RPS;
        end
      end
      S_NUM_RPS: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd64;
          sps_nxt.num_st_rps = i_rd_value[6:0];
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
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          sps_nxt.long_term_present = i_rd_value[0];
          count_nxt = '0;
          state_nxt = i_rd_value[0] ? S_NUM_LT : S_FLUSH_LT;
        end
      end
      S_NUM_LT: begin
        o_rd_valid = 1'b1;
        o_rd_kind  = RD_UE;
        if (i_rd_done) begin
          fail = i_rd_value > 32'd32;
          sps_nxt.num_lt_sps = i_rd_value[5:0];
          state_nxt = i_rd_value == '0 ? S_FLUSH_LT : S_LT_LSB;
        end
      end
      S_LT_LSB: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'(sps_r.log2_max_poc_lsb);
        if (i_rd_done) begin
          conf_nxt  = i_rd_value[15:0];
          state_nxt = S_LT_USED;
        end
      end
      S_LT_USED: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          acc_put   = 1'b1;
          acc_value = {15'd0, i_rd_value[0], conf_r};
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
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          case (state_r)
            S_TMVP: begin
              sps_nxt.temporal_mvp_enabled = i_rd_value[0];
              state_nxt = S_STRONG;
            end
            S_STRONG: begin
              sps_nxt.strong_intra_smoothing = i_rd_value[0];
              state_nxt = S_VUI_PRESENT;
            end
            default: begin
              vui_start = i_rd_value[0];
              state_nxt = i_rd_value[0] ? S_VUI_WAIT : S_EXT;
            end
          endcase
        end
      end

      // vui_parameters( ) and its hrd_parameters( ) in their own parsers, checked and dropped
      S_VUI_WAIT: begin
        o_rd_valid = hrd_rd_valid ? 1'b1 : vui_rd_valid;
        o_rd_kind  = hrd_rd_valid ? hrd_rd_kind : vui_rd_kind;
        o_rd_width = hrd_rd_valid ? hrd_rd_width : vui_rd_width;
        hrd_start  = vui_hrd_start;
        if (vui_fail || hrd_fail) begin
          fail = 1'b1;
        end else if (vui_done) begin
          state_nxt = S_EXT;
        end
      end

      // range extension tools are refused; the data of other extensions is ignored, and with it the trailing bits
      S_EXT: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          ext_other_nxt = 1'b0;
          state_nxt     = i_rd_value[0] ? S_EXT_FLAGS : S_STOP;
        end
      end
      S_EXT_FLAGS: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'd8;
        if (i_rd_done) begin
          ext_other_nxt = i_rd_value[6:0] != '0;
          state_nxt     = i_rd_value[7] ? S_RANGE_EXT : (i_rd_value[6:0] != '0 ? S_DERIVE : S_STOP);
        end
      end
      S_RANGE_EXT: begin
        o_rd_valid = 1'b1;
        o_rd_width = 6'd9;
        if (i_rd_done) begin
          if (i_rd_value[8:0] != '0) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          state_nxt = ext_other_r ? S_DERIVE : S_STOP;
        end
      end
      S_STOP: begin
        o_rd_valid = 1'b1;
        if (i_rd_done) begin
          fail      = !i_rd_value[0];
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
        o_ram_wdata = write_step_r[0] ? word_t'((2 * WORD_W)'(sps_r) >> WORD_W) : word_t'((2 * WORD_W)'(sps_r));
        write_step_nxt = write_step_r + 3'd1;
        if (write_step_r[0]) begin
          write_step_nxt = '0;
          psw_start      = 1'b1;
          state_nxt      = W_RUN;
        end
      end

      // picture parameter set in its own parser, scaling_list_data( ) here
      P_WAIT: begin
        o_rd_valid    = scaling_rd_valid ? 1'b1 : pps_rd_valid;
        o_rd_kind     = scaling_rd_valid ? scaling_rd_kind : pps_rd_kind;
        o_rd_width    = scaling_rd_valid ? scaling_rd_width : pps_rd_width;
        o_ram_en      = scaling_ram_en;
        o_ram_we      = scaling_ram_we;
        o_ram_addr    = scaling_ram_addr;
        o_ram_wdata   = scaling_ram_wdata;
        scaling_start = pps_scaling_start;
        if (pps_fail) begin
          fail       = 1'b1;
          fail_class = pps_fail_class;
        end else if (scaling_fail) begin
          fail = 1'b1;
        end else if (pps_done) begin
          id_nxt         = pps.pps_id;
          write_step_nxt = '0;
          state_nxt      = P_STAGE;
        end
      end
      P_STAGE: begin
        o_ram_en   = 1'b1;
        o_ram_we   = 1'b1;
        o_ram_addr = PS_RAM_AW'(PS_RAM_STAGE) + PS_RAM_AW'(write_step_r);
        case (write_step_r)
          3'd0:    o_ram_wdata = word_t'(pps);
          3'd1:    o_ram_wdata = word_t'(col_w);
          default: o_ram_wdata = word_t'(row_h);
        endcase
        write_step_nxt = write_step_r + 3'd1;
        if (write_step_r == 3'd2) begin
          write_step_nxt = '0;
          psw_start      = 1'b1;
          state_nxt      = W_RUN;
        end
      end

      // scaling_list_data( ) in its own parser
      S_SCALING_WAIT: begin
        o_rd_valid = scaling_rd_valid;
        o_rd_kind  = scaling_rd_kind;
        o_rd_width = scaling_rd_width;
        o_ram_en    = scaling_ram_en;
        o_ram_we    = scaling_ram_we;
        o_ram_addr  = scaling_ram_addr;
        o_ram_wdata = scaling_ram_wdata;
        if (scaling_fail) begin
          fail = 1'b1;
        end else if (scaling_done) begin
          state_nxt = S_AMP;
        end
      end

      // record write in its own unit
      W_RUN: begin
        if (psw_done) begin
          ok_nxt    = psw_ok;
          state_nxt = PS_FINISH;
        end
      end

      PS_FINISH: begin
        done_nxt  = 1'b1;
        state_nxt = PS_IDLE;
      end

      default: begin
        state_nxt = PS_IDLE;
      end
    endcase

    if (fail || i_abort) begin
      state_nxt = PS_IDLE;
    end
  end

  assign o_busy               = state_r != PS_IDLE;
  assign o_done               = done_r;
  assign o_ok                 = ok_r;
  assign o_id                 = id_r;
  assign o_fail               = fail && state_r != PS_IDLE;
  assign o_fail_class         = fail_class;
  assign o_fail_detail        = state_r == S_RPS_WAIT ? i_rps_fail_detail :
                                scaling_fail ? 8'd128 + scaling_fail_detail :
                                vps_fail ? vps_fail_detail :
                                ptl_fail ? ptl_fail_detail :
                                pps_fail ? pps_fail_detail :
                                hrd_fail ? hrd_fail_detail :
                                state_r == S_VUI_WAIT ? vui_fail_detail :
                                8'(state_r);

  nv_hdr_psw u_psw (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(psw_start),
    .i_is_sps(is_sps_r),
    .i_slot_base(slot_base),
    .i_num_st_rps(sps_r.num_st_rps),
    .i_sps_scaling(sps_r.scaling_list_enabled),
    .i_pps_scaling(pps.scaling_list_present),
    .o_done(psw_done),
    .o_ok(psw_ok),
    .o_wr_start(o_wr_start),
    .o_wr_addr(o_wr_addr),
    .o_wr_words(o_wr_words),
    .o_wr_ram_base(o_wr_ram_base),
    .i_mem_done(i_mem_done),
    .i_mem_error(i_mem_error)
  );

  nv_hdr_vui u_vui (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(vui_start),
    .i_abort(i_abort),
    .o_busy(),
    .o_done(vui_done),
    .o_hrd_start(vui_hrd_start),
    .i_hrd_done(hrd_done),
    .o_fail(vui_fail),
    .o_fail_detail(vui_fail_detail),
    .o_rd_valid(vui_rd_valid),
    .o_rd_kind(vui_rd_kind),
    .o_rd_width(vui_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value)
  );

  nv_hdr_vps u_vps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(vps_start),
    .i_abort(i_abort),
    .o_done(vps_done),
    .o_id(vps_id),
    .o_fail(vps_fail),
    .o_fail_class(vps_fail_class),
    .o_fail_detail(vps_fail_detail),
    .o_rd_valid(vps_rd_valid),
    .o_rd_kind(vps_rd_kind),
    .o_rd_width(vps_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value),
    .i_tail_ok(i_tail_ok),
    .i_tail_bad(i_tail_bad),
    .o_sub_layers(vps_sub_layers),
    .o_ptl_start(vps_ptl_start),
    .i_ptl_done(ptl_done),
    .o_hrd_start(vps_hrd_start),
    .o_hrd_common(vps_hrd_common),
    .i_hrd_done(hrd_done)
  );

  nv_hdr_ptl u_ptl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(ptl_start),
    .i_max_sub_layers_minus1(is_sps_r ? sub_layers_r : vps_sub_layers),
    .i_abort(i_abort),
    .o_done(ptl_done),
    .o_profile_ok(ptl_profile_ok),
    .o_fail(ptl_fail),
    .o_fail_detail(ptl_fail_detail),
    .o_rd_valid(ptl_rd_valid),
    .o_rd_kind(ptl_rd_kind),
    .o_rd_width(ptl_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value)
  );

  nv_hdr_hrd u_hrd (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(hrd_start),
    .i_common(is_sps_r || vps_hrd_common),
    .i_max_sub_layers_minus1(is_sps_r ? sps_r.max_sub_layers_minus1 : vps_sub_layers),
    .i_abort(i_abort),
    .o_busy(),
    .o_done(hrd_done),
    .o_fail(hrd_fail),
    .o_fail_detail(hrd_fail_detail),
    .o_rd_valid(hrd_rd_valid),
    .o_rd_kind(hrd_rd_kind),
    .o_rd_width(hrd_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value)
  );

  nv_hdr_pps u_pps (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(pps_start),
    .i_abort(i_abort),
    .o_done(pps_done),
    .o_fail(pps_fail),
    .o_fail_class(pps_fail_class),
    .o_fail_detail(pps_fail_detail),
    .o_rd_valid(pps_rd_valid),
    .o_rd_kind(pps_rd_kind),
    .o_rd_width(pps_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value),
    .o_scaling_start(pps_scaling_start),
    .i_scaling_done(scaling_done),
    .o_pps(pps),
    .o_col_w(col_w),
    .o_row_h(row_h)
  );

  nv_hdr_scaling u_scaling (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start(scaling_start),
    .i_default(scaling_default),
    .i_abort(i_abort),
    .i_base(stage_scaling),
    .o_busy(),
    .o_done(scaling_done),
    .o_fail(scaling_fail),
    .o_fail_detail(scaling_fail_detail),
    .o_rd_valid(scaling_rd_valid),
    .o_rd_kind(scaling_rd_kind),
    .o_rd_width(scaling_rd_width),
    .i_rd_done(i_rd_done),
    .i_rd_value(i_rd_value),
    .o_ram_en(scaling_ram_en),
    .o_ram_we(scaling_ram_we),
    .o_ram_addr(scaling_ram_addr),
    .o_ram_wdata(scaling_ram_wdata),
    .i_ram_rdata(i_ram_rdata)
  );
  assign o_rps_idx            = count_r;
  assign o_rps_max_dec_minus1 = sps_r.max_dec_pic_buffering_minus1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r             <= PS_IDLE;
      done_r              <= 1'b0;
      ok_r                <= 1'b0;
      count_r             <= '0;
      write_step_r        <= '0;
      acc_word_r          <= '0;
      is_sps_r            <= 1'b0;
      sub_layers_r        <= '0;
    end else begin
      state_r             <= state_nxt;
      done_r              <= done_nxt;
      ok_r                <= ok_nxt;
      count_r             <= count_nxt;
      write_step_r        <= write_step_nxt;
      acc_word_r          <= acc_word_nxt;
      is_sps_r            <= is_sps_nxt;
      sub_layers_r        <= sub_layers_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sps_r          <= sps_nxt;
    id_r           <= id_nxt;
    ext_other_r    <= ext_other_nxt;
    conf_r         <= conf_nxt;
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == PS_IDLE;
  endproperty
  assert property (p_start_idle);

  property p_sps_main_fits;
    @(posedge i_clk) 1'b1 |-> $bits(sps_rec_t) <= 2 * WORD_W && $bits(pps_rec_t) <= WORD_W;
  endproperty
  assert property (p_sps_main_fits);
`endif

endmodule
