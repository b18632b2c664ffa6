module nv_hdr_sps
  import nv_pkg::*;
  import nv_hdr_pkg::*;
#(
  parameter int unsigned MAX_PIC_WIDTH  = 4096,
  parameter int unsigned MAX_PIC_HEIGHT = 2176,
  parameter int unsigned MAX_BIT_DEPTH  = 10
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_clear,
  input  logic                     i_start,
  input  logic                     i_abort,
  input  logic [15:0]              i_max_width,
  input  logic [15:0]              i_max_height,
  input  pitch_t                   i_pitch,
  output logic                     o_busy,
  output logic                     o_done,
  output logic                     o_fail,
  output err_class_e               o_fail_class,
  output logic [7:0]               o_fail_detail,
  output logic                     o_fail_at_end,
  output logic                     o_at_stop,
  output logic                     o_id_set,
  output logic [5:0]               o_id,
  output sps_rec_t                 o_sps,
  output logic [2:0]               o_sub_layers,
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
  // profile_tier_level( ), scaling_list_data( ) and hrd_parameters( ), shared with the VPS and the PPS
  output logic                     o_ptl_start,
  input  logic                     i_ptl_done,
  input  logic                     i_ptl_profile_ok,
  input  logic [25:0]              i_max_luma_ps,
  input  logic [14:0]              i_max_side,
  input  logic                     i_ptl_fail,
  input  logic [7:0]               i_ptl_fail_detail,
  input  rd_req_t                  i_ptl_rd,
  output logic                     o_scaling_start,
  output logic                     o_scaling_default,
  input  logic                     i_scaling_done,
  input  logic                     i_scaling_fail,
  input  logic [7:0]               i_scaling_fail_detail,
  input  rd_req_t                  i_scaling_rd,
  input  logic                     i_scaling_ram_en,
  input  logic                     i_scaling_ram_we,
  input  logic [PS_RAM_AW-1:0]     i_scaling_ram_addr,
  input  word_t                    i_scaling_ram_wdata,
  output logic                     o_hrd_start,
  input  logic                     i_hrd_done,
  input  logic                     i_hrd_fail,
  input  logic [7:0]               i_hrd_fail_detail,
  input  rd_req_t                  i_hrd_rd
);

  // codes as in nv_hdr_ps, whose error details they make; the others belong to nv_hdr_sps_tail
  typedef enum logic [6:0] {
    S_IDLE        = 7'd0,
    S_VPS         = 7'd3,
    S_SUB         = 7'd4,
    S_NEST        = 7'd5,
    S_PTL         = 7'd6,
    S_ID          = 7'd7,
    S_CHROMA      = 7'd8,
    S_WIDTH       = 7'd9,
    S_HEIGHT      = 7'd10,
    S_CONF_FLAG   = 7'd11,
    S_CONF        = 7'd12,
    S_BD_LUMA     = 7'd13,
    S_BD_CHROMA   = 7'd14,
    S_POC_LSB     = 7'd15,
    S_ORDER_FLAG  = 7'd16,
    S_DEC_BUF     = 7'd17,
    S_REORDER     = 7'd18,
    S_LATENCY     = 7'd19,
    S_MIN_CB      = 7'd20,
    S_DIFF_CB     = 7'd21,
    S_MIN_TB      = 7'd22,
    S_DIFF_TB     = 7'd23,
    S_TH_INTER    = 7'd24,
    S_TH_INTRA    = 7'd25,
    S_SCALING_EN  = 7'd26,
    S_SCALING_PRESENT = 7'd27,
    S_AMP         = 7'd28,
    S_SAO         = 7'd29,
    S_PCM         = 7'd30,
    S_PCM_BD      = 7'd31,
    S_PCM_MIN     = 7'd32,
    S_PCM_DIFF    = 7'd33,
    S_PCM_LF      = 7'd34,
    S_SCALING_WAIT = 7'd57,
    S_PIC_SIZE    = 7'd63,
    S_REST        = 7'd61
  } sps_state_e;

  sps_state_e              state_r;
  sps_state_e              state_nxt;
  sps_rec_t                sps_r;
  sps_rec_t                sps_nxt;
  logic                    rest_fail_at_end;
  logic                    rest_at_stop;
  logic [24:0]             pic_samples_r;
  logic [24:0]             pic_samples_nxt;
  logic [4:0]              max_dpb_r;
  logic                    row_over_8_r;
  logic                    row_over_16_r;
  logic [4:0]              max_dpb_nxt;
  logic [2:0]              sub_layers_r;
  logic [2:0]              sub_layers_nxt;
  logic [6:0]              count_r;
  logic [6:0]              count_nxt;
  logic                    fail;
  err_class_e              fail_class;
  logic                    done;
  logic [2:0]              log2_ctb;
  logic [2:0]              max_tb_limit;
  logic [3:0]              pcm_depth_limit;
  logic                    rest_start;
  logic                    rest_done;
  logic                    rest_fail;
  err_class_e              rest_fail_class;
  logic [7:0]              rest_fail_detail;
  rd_req_t                 rest_rd;
  logic                    rest_ram_en;
  logic                    rest_ram_we;
  logic [PS_RAM_AW-1:0]    rest_ram_addr;
  word_t                   rest_ram_wdata;
  logic                    rest_rps_start;
  logic                    rest_rps_commit;
  logic [6:0]              rest_rps_idx;
  logic                    rest_psw_start;
  logic                    rest_hrd_start;
  sps_rec_t                rest_sps;

  assign log2_ctb      = sps_r.log2_ctb;
  assign pcm_depth_limit = count_r == '0 ? sps_r.bit_depth_luma : sps_r.bit_depth_chroma;
  assign max_tb_limit  = log2_ctb < 3'd5 ? log2_ctb : 3'd5;

  always_comb begin
    state_nxt         = state_r;
    sps_nxt           = sps_r;
    sub_layers_nxt    = sub_layers_r;
    count_nxt         = count_r;
    o_id_set          = 1'b0;
    done              = 1'b0;
    fail              = 1'b0;
    fail_class        = ERR_SYNTAX_RANGE;
    o_hrd_start       = 1'b0;
    o_ptl_start       = 1'b0;
    o_scaling_start   = 1'b0;
    o_scaling_default = 1'b0;
    o_rd   = '{valid: 1'b0, kind: RD_U, width: 6'd1, cont: 1'b0};
    o_rps_start       = 1'b0;
    o_rps_commit      = 1'b0;
    o_ram_en          = 1'b0;
    o_ram_we          = 1'b0;
    o_ram_addr        = '0;
    o_ram_wdata       = '0;
    o_psw_start       = 1'b0;
    rest_start        = 1'b0;
    pic_samples_nxt   = pic_samples_r;
    max_dpb_nxt       = max_dpb_r;

    if (i_clear) begin
      sps_nxt = '0;
    end

    case (state_r)
      S_IDLE: begin
        if (i_start) begin
          state_nxt = S_VPS;
        end
      end

      // sequence parameter set
      S_VPS: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd4;
        if (i_rd.done) begin
          sps_nxt.vps_id = i_rd.value[3:0];
          state_nxt      = S_SUB;
        end
      end
      S_SUB: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd3;
        if (i_rd.done) begin
          fail                          = i_rd.value > 32'd6;
          sps_nxt.max_sub_layers_minus1 = i_rd.value[2:0];
          sub_layers_nxt                = i_rd.value[2:0];
          state_nxt                     = S_NEST;
        end
      end
      S_NEST: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          fail        = sub_layers_r == '0 && !i_rd.value[0];
          o_ptl_start = !fail;
          state_nxt   = S_PTL;
        end
      end
      S_PTL: begin
        o_rd = i_ptl_rd;
        if (i_ptl_fail) begin
          fail = 1'b1;
        end else if (i_ptl_done) begin
          state_nxt = S_ID;
        end
      end
      S_ID: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (!i_ptl_profile_ok) begin
          o_rd.valid = 1'b0;
          fail       = 1'b1;
          fail_class = ERR_UNSUPPORTED;
        end else if (i_rd.done) begin
          fail           = i_rd.value > 32'd15;
          sps_nxt.sps_id = i_rd.value[3:0];
          o_id_set       = 1'b1;
          state_nxt      = S_CHROMA;
        end
      end
      S_CHROMA: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          if (i_rd.value > 32'd3) begin
            fail = 1'b1;
          end else if (i_rd.value != 32'd1) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          sps_nxt.chroma_format_idc = i_rd.value[1:0];
          state_nxt                 = S_WIDTH;
        end
      end
      S_WIDTH, S_HEIGHT: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          // a size beyond the build or the job's buffers is refused ahead of the level's limit
          if (i_rd.value == '0) begin
            fail = 1'b1;
          end else if (state_r == S_WIDTH &&
                       (i_rd.value > MAX_PIC_WIDTH || i_rd.value > 32'(i_max_width))) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end else if (state_r == S_HEIGHT &&
                       (i_rd.value > MAX_PIC_HEIGHT || i_rd.value > 32'(i_max_height))) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end else if (i_rd.value > 32'(i_max_side)) begin
            fail = 1'b1;
          end
          if (state_r == S_WIDTH) begin
            sps_nxt.width = i_rd.value[12:0];
            state_nxt     = S_HEIGHT;
          end else begin
            sps_nxt.height = i_rd.value[11:0];
            count_nxt      = '0;
            state_nxt      = S_PIC_SIZE;
          end
        end
      end
      // PicSizeInSamplesY against MaxLumaPs and the MaxDpbSize of A.4.2, over two cycles without a read, so
      // that a fault is placed at pic_height_in_luma_samples
      S_PIC_SIZE: begin
        if (count_r == '0) begin
          pic_samples_nxt = 25'(sps_r.width) * 25'(sps_r.height);
          count_nxt       = 7'd1;
        end else begin
          if (26'(pic_samples_r) > i_max_luma_ps) begin
            fail = 1'b1;
          end
          if (26'(pic_samples_r) <= (i_max_luma_ps >> 2)) begin
            max_dpb_nxt = 5'd16;
          end else if (26'(pic_samples_r) <= (i_max_luma_ps >> 1)) begin
            max_dpb_nxt = 5'd12;
          end else if (28'(pic_samples_r) <= ((28'(i_max_luma_ps) * 28'd3) >> 2)) begin
            max_dpb_nxt = 5'd8;
          end else begin
            max_dpb_nxt = 5'd6;
          end
          state_nxt = S_CONF_FLAG;
        end
      end
      S_CONF_FLAG: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = '0;
          state_nxt = i_rd.value[0] ? S_CONF : S_BD_LUMA;
        end
      end
      // offsets in chroma samples, kept in luma samples
      // steps 2 and 5 check a pair of offsets without a read, so that a fault is placed at its second offset
      S_CONF: begin
        if (count_r == 7'd2) begin
          fail      = 17'(sps_r.conf_left) + 17'(sps_r.conf_right) >= 17'(sps_r.width);
          count_nxt = 7'd3;
        end else if (count_r == 7'd5) begin
          fail      = 17'(sps_r.conf_top) + 17'(sps_r.conf_bottom) >= 17'(sps_r.height);
          state_nxt = S_BD_LUMA;
        end else begin
          o_rd.valid = 1'b1;
          o_rd.kind  = RD_UE;
          if (i_rd.done) begin
            fail = i_rd.value > 32'd4096;
            case (count_r[2:0])
              3'd0:    sps_nxt.conf_left   = 16'({i_rd.value[12:0], 1'b0});
              3'd1:    sps_nxt.conf_right  = 16'({i_rd.value[12:0], 1'b0});
              3'd3:    sps_nxt.conf_top    = 16'({i_rd.value[12:0], 1'b0});
              default: sps_nxt.conf_bottom = 16'({i_rd.value[12:0], 1'b0});
            endcase
            count_nxt = count_r + 7'd1;
          end
        end
      end
      // a row that does not fit the job's pitch is refused at bit_depth_chroma_minus8, where both depths are
      // known, ahead of the element's own checks
      S_BD_LUMA, S_BD_CHROMA: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          if (state_r == S_BD_CHROMA &&
              (row_over_8_r || (row_over_16_r && (sps_r.bit_depth_luma > 4'd8 || i_rd.value != '0)))) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end else if (i_rd.value > 32'd8) begin
            fail = 1'b1;
          end else if (i_rd.value + 32'd8 > MAX_BIT_DEPTH) begin
            fail       = 1'b1;
            fail_class = ERR_UNSUPPORTED;
          end
          if (state_r == S_BD_LUMA) begin
            sps_nxt.bit_depth_luma = 4'(i_rd.value[3:0] + 4'd8);
            state_nxt              = S_BD_CHROMA;
          end else begin
            sps_nxt.bit_depth_chroma = 4'(i_rd.value[3:0] + 4'd8);
            state_nxt                = S_POC_LSB;
          end
        end
      end
      S_POC_LSB: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail                     = i_rd.value > 32'd12;
          sps_nxt.log2_max_poc_lsb = 5'(i_rd.value[3:0] + 4'd4);
          state_nxt                = S_ORDER_FLAG;
        end
      end
      S_ORDER_FLAG: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          count_nxt = i_rd.value[0] ? 7'd0 : 7'(sub_layers_r);
          state_nxt = S_DEC_BUF;
        end
      end
      S_DEC_BUF: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd15 || i_rd.value >= 32'(max_dpb_r) ||
                 (count_r != '0 && i_rd.value[3:0] < sps_r.max_dec_pic_buffering_minus1);
          sps_nxt.max_dec_pic_buffering_minus1 = i_rd.value[3:0];
          state_nxt = S_REORDER;
        end
      end
      S_REORDER: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'(sps_r.max_dec_pic_buffering_minus1) ||
                 (count_r != '0 && i_rd.value[3:0] < sps_r.max_num_reorder);
          sps_nxt.max_num_reorder = i_rd.value[3:0];
          state_nxt = S_LATENCY;
        end
      end
      S_LATENCY: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value == 32'hffff_ffff;
          sps_nxt.max_latency_increase_plus1 = i_rd.value;
          count_nxt = count_r + 7'd1;
          state_nxt = count_r == 7'(sub_layers_r) ? S_MIN_CB : S_DEC_BUF;
        end
      end
      S_MIN_CB: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd3;
          sps_nxt.log2_min_cb = 3'(i_rd.value[1:0] + 2'd3);
          state_nxt = S_DIFF_CB;
        end
      end
      S_DIFF_CB: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd3 || 32'(sps_r.log2_min_cb) + i_rd.value > 32'd6 ||
                 32'(sps_r.log2_min_cb) + i_rd.value < 32'd4;
          sps_nxt.log2_ctb = sps_r.log2_min_cb + i_rd.value[2:0];
          state_nxt = S_MIN_TB;
        end
      end
      S_MIN_TB: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd3 || i_rd.value + 32'd2 >= 32'(sps_r.log2_min_cb);
          sps_nxt.log2_min_tb = 3'(i_rd.value[1:0] + 2'd2);
          state_nxt = S_DIFF_TB;
        end
      end
      S_DIFF_TB: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd3 || 32'(sps_r.log2_min_tb) + i_rd.value > 32'(max_tb_limit);
          sps_nxt.log2_max_tb = sps_r.log2_min_tb + i_rd.value[2:0];
          state_nxt = S_TH_INTER;
        end
      end
      S_TH_INTER, S_TH_INTRA: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'(log2_ctb - sps_r.log2_min_tb);
          if (state_r == S_TH_INTER) begin
            sps_nxt.max_th_depth_inter = i_rd.value[2:0];
            state_nxt = S_TH_INTRA;
          end else begin
            sps_nxt.max_th_depth_intra = i_rd.value[2:0];
            state_nxt = S_SCALING_EN;
          end
        end
      end
      S_SCALING_EN: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          sps_nxt.scaling_list_enabled = i_rd.value[0];
          state_nxt = i_rd.value[0] ? S_SCALING_PRESENT : S_AMP;
        end
      end
      S_SCALING_PRESENT: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          o_scaling_start   = 1'b1;
          o_scaling_default = !i_rd.value[0];
          state_nxt       = S_SCALING_WAIT;
        end
      end
      S_AMP, S_SAO, S_PCM: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          case (state_r)
            S_AMP: begin
              sps_nxt.amp_enabled = i_rd.value[0];
              state_nxt = S_SAO;
            end
            S_SAO: begin
              sps_nxt.sao_enabled = i_rd.value[0];
              state_nxt = S_PCM;
            end
            default: begin
              sps_nxt.pcm_enabled = i_rd.value[0];
              count_nxt  = '0;
              rest_start = !i_rd.value[0];
              state_nxt  = i_rd.value[0] ? S_PCM_BD : S_REST;
            end
          endcase
        end
      end
      // pcm_sample_bit_depth_luma_minus1, then the chroma element
      S_PCM_BD: begin
        o_rd.valid = 1'b1;
        o_rd.width = 6'd4;
        if (i_rd.done) begin
          fail      = i_rd.value[3:0] >= pcm_depth_limit;
          count_nxt = 7'd1;
          if (count_r == '0) begin
            sps_nxt.pcm_bit_depth_luma = i_rd.value[3:0] + 4'd1;
          end else begin
            sps_nxt.pcm_bit_depth_chroma = i_rd.value[3:0] + 4'd1;
            state_nxt = S_PCM_MIN;
          end
        end
      end
      S_PCM_MIN: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd2 || i_rd.value + 32'd3 > 32'(max_tb_limit) ||
                 i_rd.value + 32'd3 < 32'(sps_r.log2_min_cb < 3'd5 ? sps_r.log2_min_cb : 3'd5);
          sps_nxt.log2_min_pcm = 3'(i_rd.value[1:0] + 2'd3);
          state_nxt = S_PCM_DIFF;
        end
      end
      S_PCM_DIFF: begin
        o_rd.valid = 1'b1;
        o_rd.kind  = RD_UE;
        if (i_rd.done) begin
          fail = i_rd.value > 32'd2 || 32'(sps_r.log2_min_pcm) + i_rd.value > 32'(max_tb_limit);
          sps_nxt.log2_max_pcm = sps_r.log2_min_pcm + i_rd.value[2:0];
          state_nxt = S_PCM_LF;
        end
      end
      S_PCM_LF: begin
        o_rd.valid = 1'b1;
        if (i_rd.done) begin
          sps_nxt.pcm_loop_filter_disabled = i_rd.value[0];
          rest_start = 1'b1;
          state_nxt  = S_REST;
        end
      end
      // the RPS tables, VUI, extensions and staging in their own parser
      S_REST: begin
        o_rd = rest_rd;
        o_ram_en     = rest_ram_en;
        o_ram_we     = rest_ram_we;
        o_ram_addr   = rest_ram_addr;
        o_ram_wdata  = rest_ram_wdata;
        o_rps_start  = rest_rps_start;
        o_rps_commit = rest_rps_commit;
        o_psw_start  = rest_psw_start;
        o_hrd_start  = rest_hrd_start;
        if (rest_fail) begin
          fail       = 1'b1;
          fail_class = rest_fail_class;
        end else if (rest_done) begin
          done      = 1'b1;
          state_nxt = S_IDLE;
        end
      end


      // scaling_list_data( ) in its own parser
      S_SCALING_WAIT: begin
        o_rd = i_scaling_rd;
        o_ram_en    = i_scaling_ram_en;
        o_ram_we    = i_scaling_ram_we;
        o_ram_addr  = i_scaling_ram_addr;
        o_ram_wdata = i_scaling_ram_wdata;
        if (i_scaling_fail) begin
          fail = 1'b1;
        end else if (i_scaling_done) begin
          state_nxt = S_AMP;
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

  assign o_busy        = state_r != S_IDLE;
  assign o_done        = done;
  assign o_fail        = fail && state_r != S_IDLE;
  assign o_fail_class  = fail_class;
  assign o_fail_at_end = state_r == S_REST && rest_fail_at_end;
  assign o_at_stop     = state_r == S_REST && rest_at_stop;
  assign o_fail_detail = state_r == S_REST ? rest_fail_detail :
                         i_scaling_fail ? 8'd128 + i_scaling_fail_detail :
                         i_ptl_fail ? i_ptl_fail_detail :
                         8'(state_r);
  assign o_sps         = rest_sps;
  assign o_sub_layers  = sub_layers_r;
  assign o_rps_idx     = rest_rps_idx;
  assign o_id          = 6'(i_rd.value[3:0]);

  nv_hdr_sps_tail u_tail (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_clear(i_clear),
    .i_start(rest_start),
    .i_abort(i_abort),
    .i_sps(sps_r),
    .o_sps(rest_sps),
    .o_busy(),
    .o_done(rest_done),
    .o_fail(rest_fail),
    .o_fail_class(rest_fail_class),
    .o_fail_detail(rest_fail_detail),
    .o_fail_at_end(rest_fail_at_end),
    .o_at_stop(rest_at_stop),
    .o_rd(rest_rd),
    .i_rd(i_rd),
    .o_rps_start(rest_rps_start),
    .o_rps_idx(rest_rps_idx),
    .o_rps_commit(rest_rps_commit),
    .i_rps_done(i_rps_done),
    .i_rps_fail(i_rps_fail),
    .i_rps_fail_detail(i_rps_fail_detail),
    .i_rps_count_word(i_rps_count_word),
    .i_rps_delta_word(i_rps_delta_word),
    .o_ram_en(rest_ram_en),
    .o_ram_we(rest_ram_we),
    .o_ram_addr(rest_ram_addr),
    .o_ram_wdata(rest_ram_wdata),
    .o_psw_start(rest_psw_start),
    .o_hrd_start(rest_hrd_start),
    .i_hrd_done(i_hrd_done),
    .i_hrd_fail(i_hrd_fail),
    .i_hrd_fail_detail(i_hrd_fail_detail),
    .i_hrd_rd(i_hrd_rd)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      count_r      <= '0;
      sub_layers_r <= '0;
    end else begin
      state_r      <= state_nxt;
      count_r      <= count_nxt;
      sub_layers_r <= sub_layers_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sps_r         <= sps_nxt;
    pic_samples_r <= pic_samples_nxt;
    max_dpb_r     <= max_dpb_nxt;
    row_over_8_r  <= 17'(sps_r.width) > 17'(i_pitch);
    row_over_16_r <= {3'd0, sps_r.width, 1'b0} > 17'(i_pitch);
  end

`ifndef SYNTHESIS
  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE;
  endproperty
  assert property (p_start_idle);

  // the second part runs only while this parser waits for it
  property p_rest_owned;
    @(posedge i_clk) disable iff (!i_rst_n) rest_rd.valid |-> state_r == S_REST;
  endproperty
  assert property (p_rest_owned);
`endif

endmodule
