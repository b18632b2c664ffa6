#include <cstring>

#include "nv_model.h"
#include "tables.h"

namespace nv {

void ScalingList::set_default() {
  for (int size = 0; size < 4; size++)
    for (int m = 0; m < 6; m++) {
      for (int i = 0; i < 64; i++)
        list[size][m][i] = size == 0 ? 16 : (m < 3 ? kDefaultScalingIntra[i] : kDefaultScalingInter[i]);
      dc[size][m] = 16;
    }
}

// ScalingFactor of 7.4.5, stored as factor[log2 - 2][matrixId][y * n + x]
void ScalingList::expand() {
  for (int size = 0; size < 4; size++) {
    int n = 4 << size;
    int coded = size == 0 ? 4 : 8;
    const ScanPos *scan = scan_order(size == 0 ? 2 : 3, 0);
    int rep = n / coded;
    for (int m = 0; m < 6; m++) {
      // 32x32 chroma matrices do not exist for 4:2:0; take the luma matrix of the same kind
      int src = (size == 3) ? (m < 3 ? 0 : 3) : m;
      auto &f = factor[size][m];
      f.assign(n * n, 16);
      for (int i = 0; i < coded * coded; i++)
        for (int j = 0; j < rep; j++)
          for (int k = 0; k < rep; k++) {
            int x = scan[i].x * rep + k, y = scan[i].y * rep + j;
            f[y * n + x] = list[size][src][i];
          }
      if (size >= 2) f[0] = dc[size][src];
    }
  }
}

static void parse_scaling_list(BitReader &br, ScalingList &sl) {
  sl.set_default();
  for (int size = 0; size < 4; size++)
    for (int m = 0; m < 6; m += (size == 3) ? 3 : 1) {
      int pred_mode = br.flag("scaling_list_pred_mode_flag");
      int coef_num = std::min(64, 1 << (4 + (size << 1)));
      if (!pred_mode) {
        int delta = br.ue("scaling_list_pred_matrix_id_delta", size == 3 ? m / 3 : m);
        if (delta == 0) {
          for (int i = 0; i < 64; i++)
            sl.list[size][m][i] = size == 0 ? 16 : (m < 3 ? kDefaultScalingIntra[i] : kDefaultScalingInter[i]);
          sl.dc[size][m] = 16;
        } else {
          int ref = m - delta * (size == 3 ? 3 : 1);
          memcpy(sl.list[size][m], sl.list[size][ref], 64);
          sl.dc[size][m] = sl.dc[size][ref];
        }
      } else {
        int next = 8;
        if (size > 1) {
          int dc = br.se("scaling_list_dc_coef_minus8", -7, 247);
          next = dc + 8;
          sl.dc[size][m] = (uint8_t)next;
        }
        for (int i = 0; i < coef_num; i++) {
          int delta = br.se("scaling_list_delta_coef", -128, 127);
          next = (next + delta + 256) % 256;
          if (next == 0) fail(ERR_SYNTAX_RANGE, "scaling list entry is zero");
          sl.list[size][m][i] = (uint8_t)next;
        }
        if (size <= 1) sl.dc[size][m] = sl.list[size][m][0];
      }
    }
  sl.expand();
}

// the levels of Table A.8 and their MaxLumaPs
static long max_luma_ps(int level_idc) {
  switch (level_idc) {
    case 30: return 36864;
    case 60: return 122880;
    case 63: return 245760;
    case 90: return 552960;
    case 93: return 983040;
    case 120:
    case 123: return 2228224;
    case 150:
    case 153:
    case 156: return 8912896;
    case 180:
    case 183:
    case 186:
    case 255: return 35651584;
    default: return 0;
  }
}

// MaxDpbSize of A.4.2 with maxDpbPicBuf 6
static int max_dpb_size(long pic_size, long max_luma_ps) {
  if (pic_size <= (max_luma_ps >> 2)) return 16;
  if (pic_size <= (max_luma_ps >> 1)) return 12;
  if (pic_size <= ((3 * max_luma_ps) >> 2)) return 8;
  return 6;
}

// the profile fields of profile_tier_level( ), general or of a sub-layer; each flag is an element of its own, and the
// 43 reserved bits are one element, so a unit that ends inside them is recorded at their first bit
static int parse_profile_fields(BitReader &br, bool sub_layer) {
  br.u(2, sub_layer ? "sub_layer_profile_space" : "general_profile_space");
  br.u(1, sub_layer ? "sub_layer_tier_flag" : "general_tier_flag");
  int idc = (int)br.u(5, sub_layer ? "sub_layer_profile_idc" : "general_profile_idc");
  for (int j = 0; j < 32; j++)
    br.flag(sub_layer ? "sub_layer_profile_compatibility_flag" : "general_profile_compatibility_flag");
  br.flag(sub_layer ? "sub_layer_progressive_source_flag" : "general_progressive_source_flag");
  br.flag(sub_layer ? "sub_layer_interlaced_source_flag" : "general_interlaced_source_flag");
  br.flag(sub_layer ? "sub_layer_non_packed_constraint_flag" : "general_non_packed_constraint_flag");
  br.flag(sub_layer ? "sub_layer_frame_only_constraint_flag" : "general_frame_only_constraint_flag");
  size_t reserved = br.pos();
  br.u(32, sub_layer ? "sub_layer_reserved" : "general_reserved");
  try {
    br.u(11, sub_layer ? "sub_layer_reserved" : "general_reserved");
  } catch (const DecodeError &) {
    br.mark(reserved);
    throw;
  }
  br.u(1, sub_layer ? "sub_layer_inbld_flag" : "general_inbld_flag");
  return idc;
}

static void parse_profile_tier_level(BitReader &br, int max_sub_layers_minus1, int *profile_idc, int *level_idc) {
  *profile_idc = parse_profile_fields(br, false);
  *level_idc = (int)br.u(8, "general_level_idc");
  if (!max_luma_ps(*level_idc)) fail(ERR_SYNTAX_RANGE, "general_level_idc %d is no level of Table A.8", *level_idc);
  int prof_present[8] = {}, level_present[8] = {};
  for (int i = 0; i < max_sub_layers_minus1; i++) {
    prof_present[i] = br.flag("sub_layer_profile_present_flag");
    level_present[i] = br.flag("sub_layer_level_present_flag");
  }
  if (max_sub_layers_minus1 > 0)
    for (int i = max_sub_layers_minus1; i < 8; i++) br.u(2, "reserved_zero_2bits");
  for (int i = 0; i < max_sub_layers_minus1; i++) {
    if (prof_present[i]) parse_profile_fields(br, true);
    if (level_present[i]) br.u(8, "sub_layer_level_idc");
  }
}

// hrd_parameters (E.2.2) and sub_layer_hrd_parameters (E.2.3), read for their length
static void parse_hrd(BitReader &br, bool common, int max_sub_layers_minus1, bool *nal_hrd, bool *vcl_hrd,
                      bool *sub_pic) {
  if (common) {
    *nal_hrd = br.flag("nal_hrd_parameters_present_flag");
    *vcl_hrd = br.flag("vcl_hrd_parameters_present_flag");
    *sub_pic = false;
    if (*nal_hrd || *vcl_hrd) {
      *sub_pic = br.flag("sub_pic_hrd_params_present_flag");
      if (*sub_pic) {
        br.u(8, "tick_divisor_minus2");
        br.u(5, "du_cpb_removal_delay_increment_length_minus1");
        br.u(1, "sub_pic_cpb_params_in_pic_timing_sei_flag");
        br.u(5, "dpb_output_delay_du_length_minus1");
      }
      br.u(4, "bit_rate_scale");
      br.u(4, "cpb_size_scale");
      if (*sub_pic) br.u(4, "cpb_size_du_scale");
      br.u(5, "initial_cpb_removal_delay_length_minus1");
      br.u(5, "au_cpb_removal_delay_length_minus1");
      br.u(5, "dpb_output_delay_length_minus1");
    }
  }
  for (int i = 0; i <= max_sub_layers_minus1; i++) {
    bool fixed_general = br.flag("fixed_pic_rate_general_flag");
    bool fixed_within = true;
    if (!fixed_general) fixed_within = br.flag("fixed_pic_rate_within_cvs_flag");
    bool low_delay = false;
    if (fixed_within)
      br.ue("elemental_duration_in_tc_minus1", 2047);
    else
      low_delay = br.flag("low_delay_hrd_flag");
    int cpb_cnt = 1;
    if (!low_delay) cpb_cnt = (int)br.ue("cpb_cnt_minus1", 31) + 1;
    // across the CPBs of one sub_layer_hrd_parameters( ) the bit rates rise and the CPB sizes do not (E.3.3)
    for (int k = 0; k < (*nal_hrd ? 1 : 0) + (*vcl_hrd ? 1 : 0); k++) {
      uint32_t rate_prev = 0, size_prev = 0, size_du_prev = 0, rate_du_prev = 0;
      for (int j = 0; j < cpb_cnt; j++) {
        uint32_t rate = br.ue("bit_rate_value_minus1");
        if (j > 0 && rate <= rate_prev) fail(ERR_SYNTAX_RANGE, "bit_rate_value_minus1[%d] not above the previous CPB's", j);
        uint32_t size = br.ue("cpb_size_value_minus1");
        if (j > 0 && size > size_prev) fail(ERR_SYNTAX_RANGE, "cpb_size_value_minus1[%d] above the previous CPB's", j);
        if (*sub_pic) {
          uint32_t size_du = br.ue("cpb_size_du_value_minus1");
          if (j > 0 && size_du > size_du_prev)
            fail(ERR_SYNTAX_RANGE, "cpb_size_du_value_minus1[%d] above the previous CPB's", j);
          uint32_t rate_du = br.ue("bit_rate_du_value_minus1");
          if (j > 0 && rate_du <= rate_du_prev)
            fail(ERR_SYNTAX_RANGE, "bit_rate_du_value_minus1[%d] not above the previous CPB's", j);
          size_du_prev = size_du;
          rate_du_prev = rate_du;
        }
        br.flag("cbr_flag");
        rate_prev = rate;
        size_prev = size;
      }
    }
  }
}

// vui_parameters (E.2.1), read for their length
static void parse_vui(BitReader &br, int max_sub_layers_minus1) {
  if (br.flag("aspect_ratio_info_present_flag")) {
    if (br.u(8, "aspect_ratio_idc") == 255) {
      br.u(16, "sar_width");
      br.u(16, "sar_height");
    }
  }
  if (br.flag("overscan_info_present_flag")) br.flag("overscan_appropriate_flag");
  if (br.flag("video_signal_type_present_flag")) {
    br.u(3, "video_format");
    br.flag("video_full_range_flag");
    if (br.flag("colour_description_present_flag")) {
      br.u(8, "colour_primaries");
      br.u(8, "transfer_characteristics");
      br.u(8, "matrix_coeffs");
    }
  }
  if (br.flag("chroma_loc_info_present_flag")) {
    br.ue("chroma_sample_loc_type_top_field", 5);
    br.ue("chroma_sample_loc_type_bottom_field", 5);
  }
  br.flag("neutral_chroma_indication_flag");
  br.flag("field_seq_flag");
  br.flag("frame_field_info_present_flag");
  if (br.flag("default_display_window_flag")) {
    br.ue("def_disp_win_left_offset");
    br.ue("def_disp_win_right_offset");
    br.ue("def_disp_win_top_offset");
    br.ue("def_disp_win_bottom_offset");
  }
  if (br.flag("vui_timing_info_present_flag")) {
    br.u(32, "vui_num_units_in_tick");
    br.u(32, "vui_time_scale");
    if (br.flag("vui_poc_proportional_to_timing_flag")) br.ue("vui_num_ticks_poc_diff_one_minus1");
    if (br.flag("vui_hrd_parameters_present_flag")) {
      bool nal_hrd = false, vcl_hrd = false, sub_pic = false;
      parse_hrd(br, true, max_sub_layers_minus1, &nal_hrd, &vcl_hrd, &sub_pic);
    }
  }
  if (br.flag("bitstream_restriction_flag")) {
    br.flag("tiles_fixed_structure_flag");
    br.flag("motion_vectors_over_pic_boundaries_flag");
    br.flag("restricted_ref_pic_lists_flag");
    br.ue("min_spatial_segmentation_idc", 4095);
    br.ue("max_bytes_per_pic_denom", 16);
    br.ue("max_bits_per_min_cu_denom", 16);
    br.ue("log2_max_mv_length_horizontal", 16);
    br.ue("log2_max_mv_length_vertical", 15);
  }
}

// rbsp_trailing_bits of a parameter set: the stop bit and zero bits to the end of the unit, or, when the rest is
// extension data, a last 1 bit somewhere in it
static void check_trailing_bits(BitReader &br, bool extension_data) {
  size_t at = br.pos(), size = br.size_bits();
  const auto &b = br.nal()->rbsp;
  auto bit = [&](size_t p) { return (b[p >> 3] >> (7 - (p & 7))) & 1; };
  br.mark(at);
  bool any = false;
  for (size_t p = at; p < size; p++) any |= bit(p) != 0;
  if (!any) fail(ERR_RBSP_LEFTOVER, "no rbsp_stop_one_bit");
  if (extension_data) return;
  if (!bit(at)) fail(ERR_RBSP_LEFTOVER, "rbsp_stop_one_bit is 0");
  for (size_t p = at + 1; p < size; p++)
    if (bit(p)) fail(ERR_RBSP_LEFTOVER, "data after rbsp_stop_one_bit");
}

// st_ref_pic_set (7.3.7) with the derivation of 7.4.8
// max_pics is sps_max_dec_pic_buffering_minus1 of the highest sub-layer, which bounds an explicit set
static void parse_st_rps(BitReader &br, int idx, const std::vector<ShortTermRps> &sets, ShortTermRps &rps,
                         int max_pics) {
  int num_sets = (int)sets.size();
  bool inter = false;
  if (idx != 0) inter = br.flag("inter_ref_pic_set_prediction_flag");
  if (inter) {
    int delta_idx = 1;
    if (idx == num_sets) delta_idx = (int)br.ue("delta_idx_minus1", idx - 1) + 1;
    const ShortTermRps &ref = sets[idx - delta_idx];
    int sign = br.flag("delta_rps_sign");
    int abs = (int)br.ue("abs_delta_rps_minus1", 32767) + 1;
    int delta_rps = (1 - 2 * sign) * abs;
    bool used_by_curr[33], use_delta[33];
    for (int j = 0; j <= ref.num_pics(); j++) {
      used_by_curr[j] = br.flag("used_by_curr_pic_flag");
      use_delta[j] = true;
      if (!used_by_curr[j]) use_delta[j] = br.flag("use_delta_flag");
    }
    // reference set order: negatives then positives as stored
    int ref_neg = ref.num_negative, ref_pos = ref.num_positive;
    auto ref_delta = [&](int j) { return ref.delta_poc[j]; };
    int i = 0;
    int s0[32], s1[32];
    bool u0[32], u1[32];
    for (int j = ref_pos - 1; j >= 0; j--) {
      int d = ref_delta(ref_neg + j) + delta_rps;
      if (d < 0 && use_delta[ref_neg + j]) {
        s0[i] = d;
        u0[i++] = used_by_curr[ref_neg + j];
      }
    }
    if (delta_rps < 0 && use_delta[ref.num_pics()]) {
      s0[i] = delta_rps;
      u0[i++] = used_by_curr[ref.num_pics()];
    }
    for (int j = 0; j < ref_neg; j++) {
      int d = ref_delta(j) + delta_rps;
      if (d < 0 && use_delta[j]) {
        s0[i] = d;
        u0[i++] = used_by_curr[j];
      }
    }
    int nneg = i;
    i = 0;
    for (int j = ref_neg - 1; j >= 0; j--) {
      int d = ref_delta(j) + delta_rps;
      if (d > 0 && use_delta[j]) {
        s1[i] = d;
        u1[i++] = used_by_curr[j];
      }
    }
    if (delta_rps > 0 && use_delta[ref.num_pics()]) {
      s1[i] = delta_rps;
      u1[i++] = used_by_curr[ref.num_pics()];
    }
    for (int j = 0; j < ref_pos; j++) {
      int d = ref_delta(ref_neg + j) + delta_rps;
      if (d > 0 && use_delta[ref_neg + j]) {
        s1[i] = d;
        u1[i++] = used_by_curr[ref_neg + j];
      }
    }
    int npos = i;
    if (nneg + npos > 16) fail(ERR_SYNTAX_RANGE, "predicted RPS too large");
    rps.num_negative = nneg;
    rps.num_positive = npos;
    for (int k = 0; k < nneg; k++) {
      rps.delta_poc[k] = s0[k];
      rps.used[k] = u0[k];
    }
    for (int k = 0; k < npos; k++) {
      rps.delta_poc[nneg + k] = s1[k];
      rps.used[nneg + k] = u1[k];
    }
  } else {
    rps.num_negative = (int)br.ue("num_negative_pics", std::min(16, max_pics));
    rps.num_positive = (int)br.ue("num_positive_pics", std::min(16, max_pics) - rps.num_negative);
    int poc = 0;
    for (int i = 0; i < rps.num_negative; i++) {
      poc -= (int)br.ue("delta_poc_s0_minus1", 32767) + 1;
      rps.delta_poc[i] = poc;
      rps.used[i] = br.flag("used_by_curr_pic_s0_flag");
    }
    poc = 0;
    for (int i = 0; i < rps.num_positive; i++) {
      poc += (int)br.ue("delta_poc_s1_minus1", 32767) + 1;
      rps.delta_poc[rps.num_negative + i] = poc;
      rps.used[rps.num_negative + i] = br.flag("used_by_curr_pic_s1_flag");
    }
  }
}

void Decoder::parse_vps(BitReader &br) {
  int id = (int)br.u(4, "vps_video_parameter_set_id");
  br.flag("vps_base_layer_internal_flag");
  br.flag("vps_base_layer_available_flag");
  br.u(6, "vps_max_layers_minus1");
  int max_sub_layers_minus1 = (int)br.u(3, "vps_max_sub_layers_minus1");
  if (max_sub_layers_minus1 > 6) fail(ERR_SYNTAX_RANGE, "vps_max_sub_layers_minus1");
  if (!br.flag("vps_temporal_id_nesting_flag") && max_sub_layers_minus1 == 0)
    fail(ERR_SYNTAX_RANGE, "vps_temporal_id_nesting_flag 0 with one sub-layer");
  br.u(16, "vps_reserved_0xffff_16bits");
  int profile_idc = 0, level_idc = 0;
  parse_profile_tier_level(br, max_sub_layers_minus1, &profile_idc, &level_idc);
  int ordering = br.flag("vps_sub_layer_ordering_info_present_flag");
  int dpb_prev = 0, reorder_prev = 0;
  for (int i = ordering ? 0 : max_sub_layers_minus1; i <= max_sub_layers_minus1; i++) {
    int dpb = (int)br.ue("vps_max_dec_pic_buffering_minus1", 15);
    if (ordering && i > 0 && dpb < dpb_prev) fail(ERR_SYNTAX_RANGE, "vps_max_dec_pic_buffering_minus1 %d", dpb);
    int reorder = (int)br.ue("vps_max_num_reorder_pics", 15);
    if (reorder > dpb || (ordering && i > 0 && reorder < reorder_prev))
      fail(ERR_SYNTAX_RANGE, "vps_max_num_reorder_pics %d", reorder);
    br.ue("vps_max_latency_increase_plus1");
    dpb_prev = dpb;
    reorder_prev = reorder;
  }
  int max_layer_id = (int)br.u(6, "vps_max_layer_id");
  if (max_layer_id > 62) fail(ERR_SYNTAX_RANGE, "vps_max_layer_id");
  int num_layer_sets = (int)br.ue("vps_num_layer_sets_minus1", 1023) + 1;
  for (int i = 1; i < num_layer_sets; i++)
    for (int j = 0; j <= max_layer_id; j++) br.flag("layer_id_included_flag");
  if (br.flag("vps_timing_info_present_flag")) {
    br.u(32, "vps_num_units_in_tick");
    br.u(32, "vps_time_scale");
    if (br.flag("vps_poc_proportional_to_timing_flag")) br.ue("vps_num_ticks_poc_diff_one_minus1");
    int num_hrd = (int)br.ue("vps_num_hrd_parameters", num_layer_sets);
    bool nal_hrd = false, vcl_hrd = false, sub_pic = false;
    for (int i = 0; i < num_hrd; i++) {
      br.ue("hrd_layer_set_idx", num_layer_sets - 1);
      bool common = true;
      if (i > 0) common = br.flag("cprms_present_flag");
      parse_hrd(br, common, max_sub_layers_minus1, &nal_hrd, &vcl_hrd, &sub_pic);
    }
  }
  bool extension = br.flag("vps_extension_flag");
  check_trailing_bits(br, extension);
  vps_[id].valid = true;
  vps_max_layer_id_ = std::max(vps_max_layer_id_, max_layer_id);
}

// bytes of one output row: NV12 or, when either depth exceeds 8, P010
static int row_bytes(const Sps &s) {
  return s.width * (s.bit_depth_luma > 8 || s.bit_depth_chroma > 8 ? 2 : 1);
}

void Decoder::parse_sps(BitReader &br) {
  Sps s;
  s.vps_id = (int)br.u(4, "sps_video_parameter_set_id");
  s.max_sub_layers = (int)br.u(3, "sps_max_sub_layers_minus1") + 1;
  if (s.max_sub_layers > 7) fail(ERR_SYNTAX_RANGE, "sps_max_sub_layers_minus1");
  if (!br.flag("sps_temporal_id_nesting_flag") && s.max_sub_layers == 1)
    fail(ERR_SYNTAX_RANGE, "sps_temporal_id_nesting_flag 0 with one sub-layer");
  parse_profile_tier_level(br, s.max_sub_layers - 1, &s.profile_idc, &s.level_idc);
  long max_luma = max_luma_ps(s.level_idc);
  s.id = (int)br.ue("sps_seq_parameter_set_id", 15);
  s.chroma_format_idc = (int)br.ue("chroma_format_idc", 3);
  if (s.chroma_format_idc != 1) fail(ERR_UNSUPPORTED, "chroma_format_idc %d", s.chroma_format_idc);
  s.width = (int)br.ue("pic_width_in_luma_samples", 16888);
  if (s.width == 0) fail(ERR_SYNTAX_RANGE, "pic_width_in_luma_samples = 0");
  if (largest_width && s.width > largest_width) fail(ERR_UNSUPPORTED, "width %d beyond the job's buffers", s.width);
  if ((long)s.width * s.width > 8 * max_luma) fail(ERR_SYNTAX_RANGE, "width %d beyond level %d", s.width, s.level_idc);
  s.height = (int)br.ue("pic_height_in_luma_samples", 16888);
  if (s.height == 0) fail(ERR_SYNTAX_RANGE, "pic_height_in_luma_samples = 0");
  if (largest_height && s.height > largest_height)
    fail(ERR_UNSUPPORTED, "height %d beyond the job's buffers", s.height);
  if ((long)s.height * s.height > 8 * max_luma || (long)s.width * s.height > max_luma)
    fail(ERR_SYNTAX_RANGE, "%d x %d beyond level %d", s.width, s.height, s.level_idc);
  s.conf_window = br.flag("conformance_window_flag");
  if (s.conf_window) {
    s.conf_left = (int)br.ue("conf_win_left_offset", 8192);
    s.conf_right = (int)br.ue("conf_win_right_offset", 8192);
    if (2 * (s.conf_left + s.conf_right) >= s.width) fail(ERR_SYNTAX_RANGE, "conformance window wider than the picture");
    s.conf_top = (int)br.ue("conf_win_top_offset", 8192);
    s.conf_bottom = (int)br.ue("conf_win_bottom_offset", 8192);
    if (2 * (s.conf_top + s.conf_bottom) >= s.height) fail(ERR_SYNTAX_RANGE, "conformance window taller than the picture");
  }
  s.bit_depth_luma = (int)br.ue("bit_depth_luma_minus8", 8) + 8;
  if (s.bit_depth_luma > 10) fail(ERR_UNSUPPORTED, "luma bit depth above 10");
  s.bit_depth_chroma = (int)br.ue("bit_depth_chroma_minus8", 8) + 8;
  if (pitch && row_bytes(s) > pitch) fail(ERR_UNSUPPORTED, "rows of %d bytes beyond the job's pitch", row_bytes(s));
  if (s.bit_depth_chroma > 10) fail(ERR_UNSUPPORTED, "chroma bit depth above 10");
  s.log2_max_poc_lsb = (int)br.ue("log2_max_pic_order_cnt_lsb_minus4", 12) + 4;
  int ordering = br.flag("sps_sub_layer_ordering_info_present_flag");
  for (int i = ordering ? 0 : s.max_sub_layers - 1; i < s.max_sub_layers; i++) {
    s.max_dec_pic_buffering[i] = (int)br.ue("sps_max_dec_pic_buffering_minus1", 15) + 1;
    if (s.max_dec_pic_buffering[i] > max_dpb_size((long)s.width * s.height, max_luma) ||
        (ordering && i > 0 && s.max_dec_pic_buffering[i] < s.max_dec_pic_buffering[i - 1]))
      fail(ERR_SYNTAX_RANGE, "sps_max_dec_pic_buffering_minus1 %d", s.max_dec_pic_buffering[i] - 1);
    s.max_num_reorder[i] = (int)br.ue("sps_max_num_reorder_pics", 15);
    if (s.max_num_reorder[i] > s.max_dec_pic_buffering[i] - 1 ||
        (ordering && i > 0 && s.max_num_reorder[i] < s.max_num_reorder[i - 1]))
      fail(ERR_SYNTAX_RANGE, "sps_max_num_reorder_pics %d", s.max_num_reorder[i]);
    s.max_latency_increase_plus1[i] = (int)br.ue("sps_max_latency_increase_plus1");
  }
  s.log2_min_cb = (int)br.ue("log2_min_luma_coding_block_size_minus3", 3) + 3;
  s.log2_ctb = s.log2_min_cb + (int)br.ue("log2_diff_max_min_luma_coding_block_size", 3);
  if (s.log2_ctb < 4 || s.log2_ctb > 6) fail(ERR_SYNTAX_RANGE, "CTB size");
  s.log2_min_tb = (int)br.ue("log2_min_luma_transform_block_size_minus2", 3) + 2;
  if (s.log2_min_tb >= s.log2_min_cb) fail(ERR_SYNTAX_RANGE, "MinTbLog2SizeY not below MinCbLog2SizeY");
  s.log2_max_tb = s.log2_min_tb + (int)br.ue("log2_diff_max_min_luma_transform_block_size", 3);
  if (s.log2_max_tb > 5 || s.log2_max_tb > s.log2_ctb) fail(ERR_SYNTAX_RANGE, "MaxTbLog2SizeY beyond Min(CtbLog2SizeY, 5)");
  s.max_th_depth_inter = (int)br.ue("max_transform_hierarchy_depth_inter", s.log2_ctb - s.log2_min_tb);
  s.max_th_depth_intra = (int)br.ue("max_transform_hierarchy_depth_intra", s.log2_ctb - s.log2_min_tb);
  s.scaling_list_enabled = br.flag("scaling_list_enabled_flag");
  s.scaling.set_default();
  if (s.scaling_list_enabled) {
    if (br.flag("sps_scaling_list_data_present_flag")) parse_scaling_list(br, s.scaling);
  }
  s.scaling.expand();
  s.amp = br.flag("amp_enabled_flag");
  s.sao = br.flag("sample_adaptive_offset_enabled_flag");
  s.pcm = br.flag("pcm_enabled_flag");
  if (s.pcm) {
    s.pcm_bit_depth_luma = (int)br.u(4, "pcm_sample_bit_depth_luma_minus1") + 1;
    if (s.pcm_bit_depth_luma > s.bit_depth_luma) fail(ERR_SYNTAX_RANGE, "PcmBitDepthY above BitDepthY");
    s.pcm_bit_depth_chroma = (int)br.u(4, "pcm_sample_bit_depth_chroma_minus1") + 1;
    if (s.pcm_bit_depth_chroma > s.bit_depth_chroma) fail(ERR_SYNTAX_RANGE, "PcmBitDepthC above BitDepthC");
    s.log2_min_pcm = (int)br.ue("log2_min_pcm_luma_coding_block_size_minus3", 2) + 3;
    if (s.log2_min_pcm < std::min(s.log2_min_cb, 5)) fail(ERR_SYNTAX_RANGE, "Log2MinIpcmCbSizeY below MinCbLog2SizeY");
    s.log2_max_pcm = s.log2_min_pcm + (int)br.ue("log2_diff_max_min_pcm_luma_coding_block_size", 2);
    if (s.log2_max_pcm > std::min(s.log2_ctb, 5)) fail(ERR_SYNTAX_RANGE, "Log2MaxIpcmCbSizeY beyond Min(CtbLog2SizeY, 5)");
    s.pcm_loop_filter_disabled = br.flag("pcm_loop_filter_disabled_flag");
  }
  int num_st = (int)br.ue("num_short_term_ref_pic_sets", 64);
  s.st_rps.resize(num_st);
  for (int i = 0; i < num_st; i++) {
    parse_st_rps(br, i, s.st_rps, s.st_rps[i], s.max_dec_pic_buffering[s.max_sub_layers - 1] - 1);
  }
  s.long_term_present = br.flag("long_term_ref_pics_present_flag");
  if (s.long_term_present) {
    int n = (int)br.ue("num_long_term_ref_pics_sps", 32);
    for (int i = 0; i < n; i++) {
      s.lt_poc_lsb.push_back((int)br.u(s.log2_max_poc_lsb, "lt_ref_pic_poc_lsb_sps"));
      s.lt_used.push_back(br.flag("used_by_curr_pic_lt_sps_flag"));
    }
  }
  s.temporal_mvp = br.flag("sps_temporal_mvp_enabled_flag");
  s.strong_intra_smoothing = br.flag("strong_intra_smoothing_enabled_flag");
  // VUI and extensions carry nothing the decoding process uses, but are read to find the trailing bits
  if (br.flag("vui_parameters_present_flag")) parse_vui(br, s.max_sub_layers - 1);
  bool extension_data = false;
  if (br.flag("sps_extension_present_flag")) {
    bool range = br.flag("sps_range_extension_flag");
    extension_data = br.u(7, "sps_extension_7bits") != 0;
    if (range)
      for (int i = 0; i < 9; i++)
        if (br.flag("sps_range_extension tool flag")) fail(ERR_UNSUPPORTED, "range extension tool in the SPS");
  }
  check_trailing_bits(br, extension_data);
  // picture size against MinCbSizeY, at the bit after the last element
  int min_cb = 1 << s.log2_min_cb;
  if (s.width % min_cb || s.height % min_cb) fail(ERR_SYNTAX_RANGE, "picture size not a multiple of the minimum CB");

  s.ctb_size = 1 << s.log2_ctb;
  s.width_ctbs = (s.width + s.ctb_size - 1) >> s.log2_ctb;
  s.height_ctbs = (s.height + s.ctb_size - 1) >> s.log2_ctb;
  s.size_ctbs = s.width_ctbs * s.height_ctbs;
  s.min_cb_w = s.width >> s.log2_min_cb;
  s.min_cb_h = s.height >> s.log2_min_cb;
  s.valid = true;
  sps_[s.id] = s;
  sps_rbsp_[s.id] = br.nal()->rbsp;
}

void Decoder::parse_pps(BitReader &br) {
  Pps p;
  p.id = (int)br.ue("pps_pic_parameter_set_id", 63);
  p.sps_id = (int)br.ue("pps_seq_parameter_set_id", 15);
  if (!sps_[p.sps_id].valid) {
    // kept unparsed: the error belongs to the slice that names it
    pps_[p.id].valid = false;
    pending_pps_[p.id] = br.nal()->rbsp;
    pending_pps_nal_[p.id] = *br.nal();
    return;
  }
  pending_pps_[p.id].clear();
  p.dependent_slices = br.flag("dependent_slice_segments_enabled_flag");
  p.output_flag_present = br.flag("output_flag_present_flag");
  p.num_extra_slice_header_bits = (int)br.u(3, "num_extra_slice_header_bits");
  p.sign_data_hiding = br.flag("sign_data_hiding_enabled_flag");
  p.cabac_init_present = br.flag("cabac_init_present_flag");
  p.num_ref_idx_l0_default = (int)br.ue("num_ref_idx_l0_default_active_minus1", 14) + 1;
  p.num_ref_idx_l1_default = (int)br.ue("num_ref_idx_l1_default_active_minus1", 14) + 1;
  // limits that depend on the SPS are left to the activation, so only the widest ranges are checked here
  p.init_qp = 26 + br.se("init_qp_minus26", -(26 + 48), 25);
  p.constrained_intra_pred = br.flag("constrained_intra_pred_flag");
  p.transform_skip = br.flag("transform_skip_enabled_flag");
  p.cu_qp_delta = br.flag("cu_qp_delta_enabled_flag");
  if (p.cu_qp_delta) p.diff_cu_qp_delta_depth = (int)br.ue("diff_cu_qp_delta_depth", 3);
  p.cb_qp_offset = br.se("pps_cb_qp_offset", -12, 12);
  p.cr_qp_offset = br.se("pps_cr_qp_offset", -12, 12);
  p.slice_chroma_qp_offsets_present = br.flag("pps_slice_chroma_qp_offsets_present_flag");
  p.weighted_pred = br.flag("weighted_pred_flag");
  p.weighted_bipred = br.flag("weighted_bipred_flag");
  p.transquant_bypass = br.flag("transquant_bypass_enabled_flag");
  p.tiles = br.flag("tiles_enabled_flag");
  p.entropy_coding_sync = br.flag("entropy_coding_sync_enabled_flag");
  if (p.tiles) {
    p.num_tile_cols = (int)br.ue("num_tile_columns_minus1", 19) + 1;
    p.num_tile_rows = (int)br.ue("num_tile_rows_minus1", 21) + 1;
    if (p.num_tile_cols == 1 && p.num_tile_rows == 1) fail(ERR_SYNTAX_RANGE, "tiles enabled with one tile");
    p.uniform_spacing = br.flag("uniform_spacing_flag");
    if (!p.uniform_spacing) {
      for (int i = 0; i < p.num_tile_cols - 1; i++)
        p.col_width_in.push_back((int)br.ue("column_width_minus1", 1055) + 1);
      for (int i = 0; i < p.num_tile_rows - 1; i++)
        p.row_height_in.push_back((int)br.ue("row_height_minus1", 1055) + 1);
    }
    p.loop_filter_across_tiles = br.flag("loop_filter_across_tiles_enabled_flag");
  }
  p.loop_filter_across_slices = br.flag("pps_loop_filter_across_slices_enabled_flag");
  p.deblocking_control_present = br.flag("deblocking_filter_control_present_flag");
  if (p.deblocking_control_present) {
    p.deblocking_override_enabled = br.flag("deblocking_filter_override_enabled_flag");
    p.deblocking_disabled = br.flag("pps_deblocking_filter_disabled_flag");
    if (!p.deblocking_disabled) {
      p.beta_offset_div2 = br.se("pps_beta_offset_div2", -6, 6);
      p.tc_offset_div2 = br.se("pps_tc_offset_div2", -6, 6);
    }
  }
  p.scaling_list_present = br.flag("pps_scaling_list_data_present_flag");
  p.scaling.set_default();
  if (p.scaling_list_present) parse_scaling_list(br, p.scaling);
  p.scaling.expand();
  p.lists_modification_present = br.flag("lists_modification_present_flag");
  p.log2_parallel_merge_level = (int)br.ue("log2_parallel_merge_level_minus2", 4) + 2;
  p.slice_header_extension_present = br.flag("slice_segment_header_extension_present_flag");
  bool extension_data = false;
  if (br.flag("pps_extension_present_flag")) {
    bool range = br.flag("pps_range_extension_flag");
    extension_data = br.u(7, "pps_extension_7bits") != 0;
    if (range) {
      if (p.transform_skip && br.ue("log2_max_transform_skip_block_size_minus2") != 0)
        fail(ERR_UNSUPPORTED, "range extension tool in the PPS");
      if (br.flag("cross_component_prediction_enabled_flag") || br.flag("chroma_qp_offset_list_enabled_flag"))
        fail(ERR_UNSUPPORTED, "range extension tool in the PPS");
      if (br.ue("log2_sao_offset_scale_luma") || br.ue("log2_sao_offset_scale_chroma"))
        fail(ERR_UNSUPPORTED, "range extension tool in the PPS");
    }
  }
  check_trailing_bits(br, extension_data);
  p.valid = true;
  pps_[p.id] = p;
  pps_rbsp_[p.id] = br.nal()->rbsp;
  // the mark holds to the end of the picture, even when the first content is sent once more
  if (pic_active_ && p.id == pps_active_.id && pps_rbsp_[p.id] != active_pps_rbsp_) pps_changed_in_pic_ = true;
}

void Partition::build(const Sps &sps, const Pps &pps) {
  w_ctbs = sps.width_ctbs;
  h_ctbs = sps.height_ctbs;
  size = w_ctbs * h_ctbs;
  int nc = pps.tiles ? pps.num_tile_cols : 1, nr = pps.tiles ? pps.num_tile_rows : 1;
  col_bd.assign(nc + 1, 0);
  row_bd.assign(nr + 1, 0);
  for (int i = 0; i < nc; i++) {
    int w = (pps.tiles && !pps.uniform_spacing)
                ? (i < nc - 1 ? pps.col_width_in[i] : w_ctbs - col_bd[i])
                : ((i + 1) * w_ctbs) / nc - (i * w_ctbs) / nc;
    col_bd[i + 1] = col_bd[i] + w;
  }
  for (int j = 0; j < nr; j++) {
    int h = (pps.tiles && !pps.uniform_spacing)
                ? (j < nr - 1 ? pps.row_height_in[j] : h_ctbs - row_bd[j])
                : ((j + 1) * h_ctbs) / nr - (j * h_ctbs) / nr;
    row_bd[j + 1] = row_bd[j] + h;
  }
  rs_to_ts.assign(size, 0);
  ts_to_rs.assign(size, 0);
  tile_id.assign(size, 0);
  tile_of_rs.assign(size, 0);
  for (int rs = 0; rs < size; rs++) {
    int tbx = rs % w_ctbs, tby = rs / w_ctbs;
    int tx = 0, ty = 0;
    for (int i = 0; i < nc; i++)
      if (tbx >= col_bd[i]) tx = i;
    for (int j = 0; j < nr; j++)
      if (tby >= row_bd[j]) ty = j;
    int v = 0;
    for (int i = 0; i < tx; i++) v += (row_bd[ty + 1] - row_bd[ty]) * (col_bd[i + 1] - col_bd[i]);
    for (int j = 0; j < ty; j++) v += w_ctbs * (row_bd[j + 1] - row_bd[j]);
    v += (tby - row_bd[ty]) * (col_bd[tx + 1] - col_bd[tx]) + tbx - col_bd[tx];
    rs_to_ts[rs] = v;
    ts_to_rs[v] = rs;
    tile_of_rs[rs] = ty * nc + tx;
  }
  for (int ts = 0; ts < size; ts++) tile_id[ts] = tile_of_rs[ts_to_rs[ts]];
}

static void parse_pred_weight_table(BitReader &br, SliceHeader &sh) {
  sh.luma_log2_weight_denom = (int)br.ue("luma_log2_weight_denom", 7);
  sh.chroma_log2_weight_denom =
      sh.luma_log2_weight_denom + br.se("delta_chroma_log2_weight_denom", -sh.luma_log2_weight_denom,
                                        7 - sh.luma_log2_weight_denom);
  for (int l = 0; l < (sh.slice_type == SLICE_B ? 2 : 1); l++) {
    int n = sh.num_ref_idx[l];
    for (int i = 0; i < n; i++) sh.weights[l][i].luma_flag = br.flag("luma_weight_flag");
    for (int i = 0; i < n; i++) sh.weights[l][i].chroma_flag = br.flag("chroma_weight_flag");
    for (int i = 0; i < n; i++) {
      PredWeight &w = sh.weights[l][i];
      w.luma_weight = 1 << sh.luma_log2_weight_denom;
      w.luma_offset = 0;
      if (w.luma_flag) {
        w.luma_weight += br.se("delta_luma_weight", -128, 127);
        w.luma_offset = br.se("luma_offset", -128, 127);
      }
      for (int c = 0; c < 2; c++) {
        w.chroma_weight[c] = 1 << sh.chroma_log2_weight_denom;
        w.chroma_offset[c] = 0;
      }
      if (w.chroma_flag) {
        for (int c = 0; c < 2; c++) {
          w.chroma_weight[c] += br.se("delta_chroma_weight", -128, 127);
          int delta = br.se("delta_chroma_offset", -512, 511);
          w.chroma_offset[c] =
              clip3(-128, 127, (128 + delta - ((128 * w.chroma_weight[c]) >> sh.chroma_log2_weight_denom)));
        }
      }
    }
  }
}

// the limits of a PPS that depend on its SPS, checked when the pair is activated for a picture
void Decoder::check_pps_limits(const Pps &p, const Sps &s) {
  if (p.init_qp < 26 - (26 + 6 * (s.bit_depth_luma - 8)))
    fail(ERR_PARAM_SET, "init_qp_minus26 below the range of the SPS bit depth");
  if (p.cu_qp_delta && p.diff_cu_qp_delta_depth > s.log2_ctb - s.log2_min_cb)
    fail(ERR_PARAM_SET, "diff_cu_qp_delta_depth = %d beyond the SPS", p.diff_cu_qp_delta_depth);
  if (p.log2_parallel_merge_level > s.log2_ctb)
    fail(ERR_PARAM_SET, "log2_parallel_merge_level = %d beyond CtbLog2SizeY", p.log2_parallel_merge_level);
  if (p.scaling_list_present && !s.scaling_list_enabled) fail(ERR_PARAM_SET, "PPS scaling lists with the SPS's disabled");
  if (!p.tiles) return;
  if (p.num_tile_cols > s.width_ctbs || p.num_tile_rows > s.height_ctbs)
    fail(ERR_PARAM_SET, "%d x %d tiles in a picture of %d x %d CTBs", p.num_tile_cols, p.num_tile_rows, s.width_ctbs,
         s.height_ctbs);
  if (p.uniform_spacing) return;
  int used = 0;
  for (int w : p.col_width_in) used += w;
  if (used >= s.width_ctbs) fail(ERR_PARAM_SET, "tile columns exceed the picture");
  used = 0;
  for (int h : p.row_height_in) used += h;
  if (used >= s.height_ctbs) fail(ERR_PARAM_SET, "tile rows exceed the picture");
}

void Decoder::parse_slice_header(BitReader &br, const NalUnit &nal, SliceHeader &sh) {
  sh.first_slice_in_pic = br.flag("first_slice_segment_in_pic_flag");
  if (sh.first_slice_in_pic && !job_starts.empty() && job_pic_started_)
    fail(ERR_SLICE_ORDER, "a second first slice segment in the job");
  if (sh.first_slice_in_pic && (nal.type == NAL_IDR_W_RADL || nal.type == NAL_IDR_N_LP)) {
    poc_known_ = true;
    coded_poc_ = 0;
  }
  if (!sh.first_slice_in_pic && !pic_active_ && !skip_picture_)
    fail(ERR_SLICE_ORDER, "slice segment without a first slice segment in the picture");
  // a later segment is compared with the picture's first segment, element by element
  bool later = !sh.first_slice_in_pic && pic_active_;
  if (later && nal.type != nal_type_cur_) {
    br.mark(1);
    fail(ERR_SLICE_ORDER, "nal_unit_type %d in a picture of type %d", nal.type, nal_type_cur_);
  }
  if (later && nal.temporal_id_plus1 - 1 != pic_temporal_id_) {
    br.mark(13);
    fail(ERR_SLICE_ORDER, "TemporalId %d in a picture of TemporalId %d", nal.temporal_id_plus1 - 1, pic_temporal_id_);
  }
  if (nal.type >= NAL_BLA_W_LP && nal.type <= 23) {
    sh.no_output_of_prior_pics = br.flag("no_output_of_prior_pics_flag");
    if (later && sh.no_output_of_prior_pics != pic_first_sh_.no_output_of_prior_pics)
      fail(ERR_SLICE_ORDER, "no_output_of_prior_pics_flag differs from the first segment's");
  }
  sh.pps_id = (int)br.ue("slice_pic_parameter_set_id", 63);
  size_t pps_id_bit = br.element_start();
  if (later && sh.pps_id != pps_active_.id) fail(ERR_SLICE_ORDER, "slice segment with a different PPS");
  if (!pps_[sh.pps_id].valid && !pending_pps_[sh.pps_id].empty()) {
    BitReader pending(&pending_pps_nal_[sh.pps_id], 16);
    size_t id_start = br.element_start();
    try {
      parse_pps(pending);
    } catch (const DecodeError &) {
      pending_pps_[sh.pps_id].clear();
    }
    br.mark(id_start);
    if (!pps_[sh.pps_id].valid) fail(ERR_PARAM_SET, "slice names PPS %d, whose SPS was never received", sh.pps_id);
  }
  if (!pps_[sh.pps_id].valid) fail(ERR_PARAM_SET, "slice refers to missing PPS %d", sh.pps_id);
  const Pps &pps = pps_[sh.pps_id];
  if (!sps_[pps.sps_id].valid) fail(ERR_PARAM_SET, "PPS %d refers to missing SPS", sh.pps_id);
  const Sps &sps = sps_[pps.sps_id];
  bool irap = nal.type >= NAL_BLA_W_LP && nal.type <= 23;
  // decoding needs nothing of the VPS, so a missing one is recorded and the picture is still decoded
  if (sh.first_slice_in_pic && irap && !vps_[sps.vps_id].valid) {
    record_bit_ = (long long)pps_id_bit;
    report_error(ERR_PARAM_SET, "SPS " + std::to_string(pps.sps_id) + " names VPS " + std::to_string(sps.vps_id) +
                                    ", which was never received");
  }
  if (sh.first_slice_in_pic && !irap && !active_sps_rbsp_.empty() && sps_rbsp_[pps.sps_id] != active_sps_rbsp_)
    fail(ERR_PARAM_SET, "the active SPS changes at a picture that is not IRAP");
  if (sh.first_slice_in_pic) {
    check_pps_limits(pps, sps);
    if ((largest_width && sps.width > largest_width) || (largest_height && sps.height > largest_height)) {
      br.mark(pps_id_bit);
      fail(ERR_UNSUPPORTED, "%d x %d beyond the job's buffers", sps.width, sps.height);
    }
    if (pitch && row_bytes(sps) > pitch) {
      br.mark(pps_id_bit);
      fail(ERR_UNSUPPORTED, "rows of %d bytes beyond the job's pitch", row_bytes(sps));
    }
    // the reference activates the pair, which stays active when a later element of the header fails
    pps_active_ = pps;
    sps_active_ = sps;
    active_sps_rbsp_ = sps_rbsp_[pps.sps_id];
    active_pps_rbsp_ = pps_rbsp_[sh.pps_id];
  }
  // the segment's own PPS may have been parsed with other contents, so it is dropped before anything else of it
  // is read
  if (!sh.first_slice_in_pic && pic_active_ && sh.pps_id == pps_active_.id && pps_changed_in_pic_)
    fail(ERR_PARAM_SET, "PPS %d changed its contents inside the picture", sh.pps_id);

  sh.dependent = false;
  sh.segment_addr = 0;
  sh.addr_bit = 16;
  if (!sh.first_slice_in_pic) {
    if (pps.dependent_slices) sh.dependent = br.flag("dependent_slice_segment_flag");
    sh.segment_addr = (int)br.u(ceil_log2(sps.size_ctbs), "slice_segment_address");
    sh.addr_bit = br.element_start();
    if (sh.segment_addr >= sps.size_ctbs) fail(ERR_SYNTAX_RANGE, "slice_segment_address %d", sh.segment_addr);
  }
  if (sh.dependent) {
    // a dependent segment takes every field of its slice's independent segment
    SliceHeader keep = sh;
    sh = prev_indep_sh_;
    sh.first_slice_in_pic = keep.first_slice_in_pic;
    sh.no_output_of_prior_pics = keep.no_output_of_prior_pics;
    sh.dependent = true;
    sh.segment_addr = keep.segment_addr;
    sh.addr_bit = keep.addr_bit;
  } else {
    sh.slice_addr_rs = sh.segment_addr;
  }
  hdr_segment_addr_ = sh.segment_addr;
  hdr_slice_addr_ = sh.slice_addr_rs;
  if (!sh.dependent) {
    for (int i = 0; i < pps.num_extra_slice_header_bits; i++) br.u(1, "slice_reserved_flag");
    sh.slice_type = (int)br.ue("slice_type", 2);
    sh.pic_output_flag = true;
    if (pps.output_flag_present) {
      sh.pic_output_flag = br.flag("pic_output_flag");
      if (later && sh.pic_output_flag != pic_first_sh_.pic_output_flag)
        fail(ERR_SLICE_ORDER, "pic_output_flag differs from the first segment's");
    }
    bool idr = nal.type == NAL_IDR_W_RADL || nal.type == NAL_IDR_N_LP;
    if (nal.type >= NAL_BLA_W_LP && nal.type <= 23 && sh.slice_type != SLICE_I)
      fail(ERR_SYNTAX_RANGE, "IRAP picture with slice_type %d", sh.slice_type);
    sh.poc_lsb = 0;
    sh.st_rps = ShortTermRps();
    sh.st_rps.num_negative = sh.st_rps.num_positive = 0;
    sh.num_long_term_sps = sh.num_long_term_pics = 0;
    sh.temporal_mvp = false;
    sh.st_rps_bits = 0;
    if (!idr) {
      sh.poc_lsb = (int)br.u(sps.log2_max_poc_lsb, "slice_pic_order_cnt_lsb");
      sh.poc_bit = br.element_start();
      if (later && sh.poc_lsb != pic_first_sh_.poc_lsb) fail(ERR_SLICE_ORDER, "slice segment with another POC");
      // the picture's order is checked at its POC, ahead of the header's later elements
      if (sh.first_slice_in_pic) {
        bool irap = nal.type >= NAL_BLA_W_LP && nal.type <= 23;
        bool no_rasl = irap ? (nal.type <= NAL_BLA_N_LP || first_picture_ || after_eos_) : no_rasl_output_;
        bool skip = (!irap && first_picture_ && job_starts.empty()) || ((nal.type == 8 || nal.type == NAL_RASL_R) && no_rasl);
        poc_known_ = true;
        coded_poc_ = picture_order_count(sh, sps, irap && no_rasl);
        if (!skip) check_picture_order(nal, sh, sps, irap && no_rasl);
      }
      sh.st_rps_sps_flag = br.flag("short_term_ref_pic_set_sps_flag");
      sh.rps_bit = br.element_start();
      if (!sh.st_rps_sps_flag) {
        size_t start = br.pos();
        parse_st_rps(br, (int)sps.st_rps.size(), sps.st_rps, sh.st_rps, sps.max_dec_pic_buffering[sps.max_sub_layers - 1] - 1);
        sh.st_rps_bits = (int)(br.pos() - start);
      } else {
        if (sps.st_rps.empty()) fail(ERR_SYNTAX_RANGE, "short_term_ref_pic_set_sps_flag with no sets");
        sh.st_rps_idx = 0;
        if (sps.st_rps.size() > 1)
          sh.st_rps_idx = (int)br.u(ceil_log2((uint32_t)sps.st_rps.size()), "short_term_ref_pic_set_idx");
        if (sh.st_rps_idx >= (int)sps.st_rps.size()) fail(ERR_SYNTAX_RANGE, "short_term_ref_pic_set_idx");
        sh.st_rps = sps.st_rps[sh.st_rps_idx];
      }
      if (sps.long_term_present) {
        if (!sps.lt_poc_lsb.empty())
          sh.num_long_term_sps = (int)br.ue("num_long_term_sps", (uint32_t)sps.lt_poc_lsb.size());
        sh.num_long_term_pics = (int)br.ue("num_long_term_pics", 32 - sh.num_long_term_sps);
        if (sh.st_rps.num_pics() + sh.num_long_term_sps + sh.num_long_term_pics >
            sps.max_dec_pic_buffering[sps.max_sub_layers - 1] - 1)
          fail(ERR_SYNTAX_RANGE, "%d pictures in the RPS", sh.st_rps.num_pics() + sh.num_long_term_sps + sh.num_long_term_pics);
        long long msb_cycle_prev = 0;
        for (int i = 0; i < sh.num_long_term_sps + sh.num_long_term_pics; i++) {
          int lsb;
          if (i < sh.num_long_term_sps) {
            int idx = 0;
            if (sps.lt_poc_lsb.size() > 1)
              idx = (int)br.u(ceil_log2((uint32_t)sps.lt_poc_lsb.size()), "lt_idx_sps");
            if (idx >= (int)sps.lt_poc_lsb.size()) fail(ERR_SYNTAX_RANGE, "lt_idx_sps");
            lsb = sps.lt_poc_lsb[idx];
            sh.lt_used[i] = sps.lt_used[idx];
          } else {
            lsb = (int)br.u(sps.log2_max_poc_lsb, "poc_lsb_lt");
            sh.lt_used[i] = br.flag("used_by_curr_pic_lt_flag");
          }
          sh.lt_msb_present[i] = br.flag("delta_poc_msb_present_flag");
          long long cycle = 0;
          // 7.4.7.1 bounds the element by 2^(32 - log2_max_pic_order_cnt_lsb_minus4 - 4)
          if (sh.lt_msb_present[i]) cycle = br.ue("delta_poc_msb_cycle_lt", 1u << (32 - sps.log2_max_poc_lsb));
          if (i != 0 && i != sh.num_long_term_sps) cycle += msb_cycle_prev;
          msb_cycle_prev = cycle;
          sh.lt_poc[i] = lsb;
          sh.lt_cycle[i] = cycle;
        }
      }
      sh.rps_syntax.clear();
      for (size_t p = sh.rps_bit; p < br.pos(); p++) sh.rps_syntax.push_back((nal.rbsp[p >> 3] >> (7 - (p & 7))) & 1);
      if (later && sh.rps_syntax != pic_first_sh_.rps_syntax) {
        br.mark(sh.rps_bit);
        fail(ERR_SLICE_ORDER, "reference picture set differs from the first segment's");
      }
      if (sps.temporal_mvp) {
        sh.temporal_mvp = br.flag("slice_temporal_mvp_enabled_flag");
        if (later && sh.temporal_mvp != pic_first_sh_.temporal_mvp)
          fail(ERR_SLICE_ORDER, "slice_temporal_mvp_enabled_flag differs from the first segment's");
      }
    }
    sh.sao_luma = sh.sao_chroma = false;
    if (sps.sao) {
      sh.sao_luma = br.flag("slice_sao_luma_flag");
      sh.sao_chroma = br.flag("slice_sao_chroma_flag");
    }
    // NumPicTotalCurr
    int total = 0;
    for (int i = 0; i < sh.st_rps.num_pics(); i++) total += sh.st_rps.used[i];
    for (int i = 0; i < sh.num_long_term_sps + sh.num_long_term_pics; i++) total += sh.lt_used[i];
    sh.num_pic_total_curr = total;

    sh.num_ref_idx[0] = sh.num_ref_idx[1] = 0;
    sh.list_mod_flag[0] = sh.list_mod_flag[1] = false;
    sh.mvd_l1_zero = false;
    sh.cabac_init_flag = false;
    sh.collocated_from_l0 = true;
    sh.collocated_ref_idx = 0;
    sh.weights_present = false;
    sh.max_num_merge_cand = 5;
    if (sh.slice_type != SLICE_I) {
      sh.num_ref_idx[0] = pps.num_ref_idx_l0_default;
      sh.num_ref_idx[1] = sh.slice_type == SLICE_B ? pps.num_ref_idx_l1_default : 0;
      if (br.flag("num_ref_idx_active_override_flag")) {
        sh.num_ref_idx[0] = (int)br.ue("num_ref_idx_l0_active_minus1", 14) + 1;
        if (sh.slice_type == SLICE_B) sh.num_ref_idx[1] = (int)br.ue("num_ref_idx_l1_active_minus1", 14) + 1;
      }
      if (total == 0) fail(ERR_SYNTAX_RANGE, "inter slice with an empty current RPS");
      if (pps.lists_modification_present && total > 1) {
        int bits = ceil_log2((uint32_t)total);
        for (int l = 0; l < (sh.slice_type == SLICE_B ? 2 : 1); l++) {
          sh.list_mod_flag[l] = br.flag("ref_pic_list_modification_flag");
          if (sh.list_mod_flag[l])
            for (int i = 0; i < sh.num_ref_idx[l]; i++) {
              sh.list_entry[l][i] = (int)br.u(bits, "list_entry");
              if (sh.list_entry[l][i] >= total) fail(ERR_SYNTAX_RANGE, "list_entry");
            }
        }
      }
      if (sh.slice_type == SLICE_B) sh.mvd_l1_zero = br.flag("mvd_l1_zero_flag");
      if (pps.cabac_init_present) sh.cabac_init_flag = br.flag("cabac_init_flag");
      if (sh.temporal_mvp) {
        if (sh.slice_type == SLICE_B) sh.collocated_from_l0 = br.flag("collocated_from_l0_flag");
        int n = sh.num_ref_idx[sh.collocated_from_l0 ? 0 : 1];
        size_t at = br.pos();
        if (n > 1) sh.collocated_ref_idx = (int)br.ue("collocated_ref_idx", n - 1);
        if (later && pic_col_set_ && collocated_poc(sh) != pic_col_poc_) {
          br.mark(at);
          fail(ERR_SLICE_ORDER, "collocated picture differs from the picture's");
        }
      }
      if ((pps.weighted_pred && sh.slice_type == SLICE_P) || (pps.weighted_bipred && sh.slice_type == SLICE_B)) {
        sh.weights_present = true;
        parse_pred_weight_table(br, sh);
        for (int l = 0; l < 2; l++)
          for (int i = 0; i < sh.num_ref_idx[l]; i++)
            if (sh.weights[l][i].luma_flag || sh.weights[l][i].chroma_flag) count("explicit_weight");
      }
      sh.max_num_merge_cand = 5 - (int)br.ue("five_minus_max_num_merge_cand", 4);
    }
    int qp_bd = 6 * (sps.bit_depth_luma - 8);
    sh.slice_qp_delta = br.se("slice_qp_delta", -(pps.init_qp + qp_bd), 51 - pps.init_qp);
    sh.slice_qp = pps.init_qp + sh.slice_qp_delta;
    sh.cb_qp_offset = sh.cr_qp_offset = 0;
    if (pps.slice_chroma_qp_offsets_present) {
      sh.cb_qp_offset = br.se("slice_cb_qp_offset", -12, 12);
      if (std::abs(pps.cb_qp_offset + sh.cb_qp_offset) > 12) fail(ERR_SYNTAX_RANGE, "Cb QP offsets");
      sh.cr_qp_offset = br.se("slice_cr_qp_offset", -12, 12);
      if (std::abs(pps.cr_qp_offset + sh.cr_qp_offset) > 12) fail(ERR_SYNTAX_RANGE, "Cr QP offsets");
    }
    sh.deblocking_override = false;
    if (pps.deblocking_override_enabled) sh.deblocking_override = br.flag("deblocking_filter_override_flag");
    sh.deblocking_disabled = pps.deblocking_disabled;
    sh.beta_offset_div2 = pps.beta_offset_div2;
    sh.tc_offset_div2 = pps.tc_offset_div2;
    if (sh.deblocking_override) {
      sh.deblocking_disabled = br.flag("slice_deblocking_filter_disabled_flag");
      if (!sh.deblocking_disabled) {
        sh.beta_offset_div2 = br.se("slice_beta_offset_div2", -6, 6);
        sh.tc_offset_div2 = br.se("slice_tc_offset_div2", -6, 6);
      }
    }
    sh.loop_filter_across_slices = pps.loop_filter_across_slices;
    if (pps.loop_filter_across_slices && (sh.sao_luma || sh.sao_chroma || !sh.deblocking_disabled))
      sh.loop_filter_across_slices = br.flag("slice_loop_filter_across_slices_enabled_flag");
  }

  sh.num_entry_points = 0;
  sh.offset_len = 0;
  sh.entry_point_offset.clear();
  if (pps.tiles || pps.entropy_coding_sync) {
    int max_ep = pps.tiles && pps.entropy_coding_sync ? pps.num_tile_cols * sps.height_ctbs - 1
                 : pps.tiles                           ? pps.num_tile_cols * pps.num_tile_rows - 1
                                                       : sps.height_ctbs - 1;
    sh.num_entry_points = (int)br.ue("num_entry_point_offsets", max_ep);
    if (sh.num_entry_points > 0) {
      sh.offset_len = (int)br.ue("offset_len_minus1", 31) + 1;
      for (int i = 0; i < sh.num_entry_points; i++)
        sh.entry_point_offset.push_back(br.u(sh.offset_len, "entry_point_offset_minus1") + 1);
    }
  }
  if (pps.slice_header_extension_present) {
    int len = (int)br.ue("slice_segment_header_extension_length", 256);
    for (int i = 0; i < len; i++) br.u(8, "slice_segment_header_extension_data_byte");
  }
  // byte_alignment()
  if (br.u(1, "alignment_bit_equal_to_one") != 1) fail(ERR_SYNTAX_RANGE, "alignment_bit_equal_to_one is 0");
  while (!br.byte_aligned())
    if (br.u(1, "alignment_bit_equal_to_zero") != 0) fail(ERR_SYNTAX_RANGE, "alignment bit is 1");
  sh.data_bit = br.pos();
  if (!sh.dependent) prev_indep_sh_ = sh;
}

}  // namespace nv
