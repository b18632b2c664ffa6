"""VPS, SPS, PPS and slice segment header writers (7.3.2, 7.3.6 and 7.3.7 of ITU-T H.265)."""

from bits import BitWriter

NAL_TRAIL_N = 0
NAL_TRAIL_R = 1
NAL_TSA_N = 2
NAL_STSA_N = 4
NAL_RADL_N = 6
NAL_RADL_R = 7
NAL_RASL_N = 8
NAL_RASL_R = 9
NAL_BLA_W_LP = 16
NAL_BLA_W_RADL = 17
NAL_BLA_N_LP = 18
NAL_IDR_W_RADL = 19
NAL_IDR_N_LP = 20
NAL_CRA = 21
NAL_VPS = 32
NAL_SPS = 33
NAL_PPS = 34

SLICE_B = 0
SLICE_P = 1
SLICE_I = 2


def ceil_log2(value):
    return (value - 1).bit_length() if value > 1 else 0


NAL_AUD = 35
NAL_EOS = 36


def profile_layer(bw, main10):
    bw.u(2, 0)
    bw.u(1, 0)
    bw.u(5, 2 if main10 else 1)
    for j in range(32):
        bw.mark("general_profile_compatibility_flag[%d]" % j)
        bw.flag(j == 2 or (j == 1 and not main10))
    bw.u(1, 1)
    bw.u(1, 0)
    bw.u(1, 0)
    bw.u(1, 1)
    bw.u(32, 0)
    bw.u(11, 0)
    bw.u(1, 0)


def profile_tier_level(bw, sps):
    main10 = sps.bit_depth_luma > 8 or sps.bit_depth_chroma > 8
    profile_layer(bw, main10)
    bw.u(8, sps.level_idc)
    sub = sps.sub_layers - 1
    for profile_present, level_present in sps.sub_layer_ptl:
        bw.flag(profile_present)
        bw.flag(level_present)
    if sub > 0:
        for _ in range(sub, 8):
            bw.u(2, 0)
    for profile_present, level_present in sps.sub_layer_ptl:
        if profile_present:
            profile_layer(bw, main10)
        if level_present:
            bw.u(8, sps.level_idc)


def sub_layer_ordering(bw, sps):
    bw.flag(sps.sub_layer_ordering_present)
    first = 0 if sps.sub_layer_ordering_present else sps.sub_layers - 1
    for dpb, reorder, latency in sps.sub_layer_info[first:]:
        bw.ue(dpb)
        bw.ue(reorder)
        bw.ue(latency)


def vps_rbsp(sps, bw=None):
    bw = bw or BitWriter()
    bw.u(4, sps.vps_id)
    bw.u(1, 1)
    bw.u(1, 1)
    bw.mark("vps_max_layers_minus1")
    bw.u(6, 0)
    bw.u(3, sps.sub_layers - 1)
    bw.flag(sps.temporal_id_nesting)
    bw.mark("vps_reserved_0xffff_16bits")
    bw.u(16, 0xFFFF)
    profile_tier_level(bw, sps)
    sub_layer_ordering(bw, sps)
    bw.u(6, 0)
    bw.ue(0)
    timing = getattr(sps, "vps_timing", None)
    bw.flag(timing is not None)
    if timing is not None:
        # vps_timing_info( ) with one hrd_parameters( ) for layer set 0
        units, scale, ticks_minus1 = timing.units, timing.scale, timing.ticks_minus1
        bw.u(32, units)
        bw.u(32, scale)
        bw.flag(ticks_minus1 is not None)
        if ticks_minus1 is not None:
            bw.ue(ticks_minus1)
        bw.ue(1)
        bw.ue(0)
        hrd_parameters(bw, timing.hrd)
    bw.u(1, 0)
    bw.trailing_bits()
    return bw.data()


def aud_rbsp(slice_types):
    bw = BitWriter()
    bw.u(3, 2 if 0 in slice_types else 1 if 1 in slice_types else 0)
    bw.trailing_bits()
    return bw.data()


def predict_rps(ref, delta_rps, used, use_delta):
    """Derives a short-term RPS from a reference set by equations 7-61 and 7-62."""
    negative = [e for e in ref if e[0] < 0]
    positive = [e for e in ref if e[0] > 0]
    count = len(ref)
    s0, s1 = [], []
    for j in range(len(positive) - 1, -1, -1):
        d = positive[j][0] + delta_rps
        if d < 0 and use_delta[len(negative) + j]:
            s0.append((d, used[len(negative) + j]))
    if delta_rps < 0 and use_delta[count]:
        s0.append((delta_rps, used[count]))
    for j in range(len(negative)):
        d = negative[j][0] + delta_rps
        if d < 0 and use_delta[j]:
            s0.append((d, used[j]))
    for j in range(len(negative) - 1, -1, -1):
        d = negative[j][0] + delta_rps
        if d > 0 and use_delta[j]:
            s1.append((d, used[j]))
    if delta_rps > 0 and use_delta[count]:
        s1.append((delta_rps, used[count]))
    for j in range(len(positive)):
        d = positive[j][0] + delta_rps
        if d > 0 and use_delta[len(negative) + j]:
            s1.append((d, used[len(negative) + j]))
    return s0 + s1


def prediction_flags(ref, delta_rps, target):
    """The used_by_curr_pic_flag and use_delta_flag values that turn ref into target, or None."""
    wanted = dict(target)
    deltas = [d + delta_rps for d, _ in ref] + [delta_rps]
    used = [wanted.get(d, False) for d in deltas]
    use_delta = [d in wanted for d in deltas]
    if predict_rps(ref, delta_rps, used, use_delta) != list(target):
        return None
    return used, use_delta


def st_ref_pic_set(bw, rps, idx, sets=(), predict=None):
    # rps is a list of (delta_poc, used) with negative deltas first in decreasing order, then positive ones
    if idx != 0:
        bw.flag(predict is not None)
    if predict is not None:
        delta_idx, delta_rps = predict
        if idx == len(sets):
            bw.ue(delta_idx - 1)
        ref = sets[idx - delta_idx]
        used, use_delta = prediction_flags(ref, delta_rps, rps)
        bw.u(1, 1 if delta_rps < 0 else 0)
        bw.ue(abs(delta_rps) - 1)
        for u, d in zip(used, use_delta):
            bw.flag(u)
            if not u:
                bw.flag(d)
        return
    negative = [e for e in rps if e[0] < 0]
    positive = [e for e in rps if e[0] > 0]
    bw.ue(len(negative))
    bw.ue(len(positive))
    previous = 0
    for delta, used in negative:
        bw.ue(previous - delta - 1)
        bw.flag(used)
        previous = delta
    previous = 0
    for delta, used in positive:
        bw.ue(delta - previous - 1)
        bw.flag(used)
        previous = delta


def scaling_list_data(bw, lists):
    """lists[size_id][matrix_id] is ('copy', delta) or ('coded', dc, values) (7.3.4)."""
    for size_id in range(4):
        for matrix_id in range(0, 6, 3 if size_id == 3 else 1):
            entry = lists[size_id][matrix_id]
            bw.flag(entry[0] == "coded")
            if entry[0] == "copy":
                bw.ue(entry[1])
                continue
            _, dc, values = entry
            previous = 8
            if size_id > 1:
                bw.se(dc - 8)
                previous = dc
            for value in values:
                bw.se(((value - previous + 128) % 256) - 128)
                previous = value


def hrd_parameters(bw, hrd):
    """hrd_parameters( 1, 0 ) of E.2.2 with the values drawn in hrd."""
    bw.flag(hrd.nal)
    bw.flag(hrd.vcl)
    if hrd.nal or hrd.vcl:
        bw.flag(hrd.sub_pic)
        if hrd.sub_pic:
            bw.u(8, hrd.tick_divisor_minus2)
            bw.mark("du_cpb_removal_delay_increment_length_minus1")
            bw.u(5, hrd.du_delay_length_minus1)
            bw.flag(hrd.sub_pic_in_sei)
            bw.u(5, hrd.du_output_delay_length_minus1)
        bw.u(4, hrd.bit_rate_scale)
        bw.mark("cpb_size_scale")
        bw.u(4, hrd.cpb_size_scale)
        if hrd.sub_pic:
            bw.u(4, hrd.cpb_size_du_scale)
        for name, length in zip(("initial_cpb_removal_delay_length_minus1", "au_cpb_removal_delay_length_minus1",
                                 "dpb_output_delay_length_minus1"), hrd.delay_lengths_minus1):
            bw.mark(name)
            bw.u(5, length)
    bw.flag(hrd.fixed_general)
    if not hrd.fixed_general:
        bw.flag(hrd.fixed_within_cvs)
    if hrd.fixed_general or hrd.fixed_within_cvs:
        bw.ue(hrd.elemental_duration_minus1)
    else:
        bw.flag(hrd.low_delay)
    if not hrd.low_delay:
        bw.ue(len(hrd.cpbs) - 1)
    for present in (hrd.nal, hrd.vcl):
        if present:
            for rate, size, du_size, du_rate, cbr in hrd.cpbs:
                bw.ue(rate)
                bw.ue(size)
                if hrd.sub_pic:
                    bw.ue(du_size)
                    bw.ue(du_rate)
                bw.flag(cbr)


def vui_parameters(bw, vui):
    """vui_parameters( ) of E.2.1. Fields that would constrain the drawn syntax keep their permissive values."""
    bw.flag(vui.aspect_ratio is not None)
    if vui.aspect_ratio is not None:
        bw.u(8, vui.aspect_ratio[0])
        if vui.aspect_ratio[0] == 255:
            bw.u(16, vui.aspect_ratio[1])
            bw.u(16, vui.aspect_ratio[2])
    bw.flag(vui.overscan is not None)
    if vui.overscan is not None:
        bw.flag(vui.overscan)
    bw.flag(vui.signal is not None)
    if vui.signal is not None:
        video_format, full_range, colour = vui.signal
        bw.u(3, video_format)
        bw.flag(full_range)
        bw.flag(colour is not None)
        if colour is not None:
            for name, value in zip(("colour_primaries", "transfer_characteristics", "matrix_coeffs"), colour):
                bw.mark(name)
                bw.u(8, value)
    bw.flag(vui.chroma_loc is not None)
    if vui.chroma_loc is not None:
        bw.ue(vui.chroma_loc[0])
        bw.ue(vui.chroma_loc[1])
    bw.flag(vui.neutral_chroma)
    bw.u(1, 0)
    bw.u(1, 0)
    bw.flag(vui.display_window is not None)
    if vui.display_window is not None:
        for offset in vui.display_window:
            bw.ue(offset)
    bw.flag(vui.timing is not None)
    if vui.timing is not None:
        units, scale, ticks_minus1 = vui.timing
        bw.u(32, units)
        bw.mark("vui_time_scale")
        bw.u(32, scale)
        bw.flag(ticks_minus1 is not None)
        if ticks_minus1 is not None:
            bw.ue(ticks_minus1)
        bw.flag(vui.hrd is not None)
        if vui.hrd is not None:
            hrd_parameters(bw, vui.hrd)
    bw.flag(vui.restriction)
    if vui.restriction:
        bw.u(1, 0)
        bw.u(1, 1)
        bw.flag(vui.restricted_lists)
        bw.ue(0)
        bw.ue(0)
        bw.ue(0)
        bw.ue(15)
        bw.ue(15)


def sps_rbsp(sps, bw=None):
    bw = bw or BitWriter()
    bw.u(4, sps.vps_id)
    bw.u(3, sps.sub_layers - 1)
    bw.flag(sps.temporal_id_nesting)
    profile_tier_level(bw, sps)
    bw.ue(sps.sps_id)
    bw.ue(1)
    bw.ue(sps.width)
    bw.ue(sps.height)
    bw.flag(sps.conf_window is not None)
    if sps.conf_window is not None:
        for offset in sps.conf_window:
            bw.ue(offset)
    bw.ue(sps.bit_depth_luma - 8)
    bw.ue(sps.bit_depth_chroma - 8)
    bw.ue(sps.log2_max_poc_lsb - 4)
    sub_layer_ordering(bw, sps)
    bw.ue(sps.log2_min_cb - 3)
    bw.ue(sps.log2_ctb - sps.log2_min_cb)
    bw.ue(sps.log2_min_tb - 2)
    bw.ue(sps.log2_max_tb - sps.log2_min_tb)
    bw.ue(sps.max_th_depth_inter)
    bw.ue(sps.max_th_depth_intra)
    bw.flag(sps.scaling_list_enabled)
    if sps.scaling_list_enabled:
        bw.flag(sps.scaling_lists is not None)
        if sps.scaling_lists is not None:
            scaling_list_data(bw, sps.scaling_lists)
    bw.flag(sps.amp)
    bw.flag(sps.sao)
    bw.flag(sps.pcm is not None)
    if sps.pcm is not None:
        bw.u(4, sps.pcm.bit_depth_luma - 1)
        bw.mark("pcm_sample_bit_depth_chroma_minus1")
        bw.u(4, sps.pcm.bit_depth_chroma - 1)
        bw.ue(sps.pcm.log2_min - 3)
        bw.ue(sps.pcm.log2_max - sps.pcm.log2_min)
        bw.flag(sps.pcm.loop_filter_disabled)
    bw.ue(len(sps.st_rps))
    for idx, rps in enumerate(sps.st_rps):
        st_ref_pic_set(bw, rps, idx, sps.st_rps, sps.st_rps_predict.get(idx))
    bw.flag(sps.long_term_present)
    if sps.long_term_present:
        bw.ue(len(sps.lt_sps))
        for lsb, used in sps.lt_sps:
            bw.u(sps.log2_max_poc_lsb, lsb)
            bw.flag(used)
    bw.flag(sps.temporal_mvp)
    bw.flag(sps.strong_intra)
    bw.flag(sps.vui is not None)
    if sps.vui is not None:
        vui_parameters(bw, sps.vui)
    bw.u(1, 0)
    bw.trailing_bits()
    return bw.data()


def pps_rbsp(pps, bw=None):
    bw = bw or BitWriter()
    bw.ue(pps.pps_id)
    bw.ue(pps.sps_id)
    bw.flag(pps.dependent_slices)
    bw.mark("output_flag_present_flag")
    bw.flag(pps.output_flag_present)
    bw.mark("num_extra_slice_header_bits")
    bw.u(3, pps.num_extra_bits)
    bw.flag(pps.sign_hiding)
    bw.mark("cabac_init_present_flag")
    bw.flag(pps.cabac_init_present)
    bw.ue(pps.num_ref_l0_default - 1)
    bw.ue(pps.num_ref_l1_default - 1)
    bw.se(pps.init_qp - 26)
    bw.flag(pps.constrained_intra)
    bw.flag(pps.transform_skip)
    bw.mark("cu_qp_delta_enabled_flag")
    bw.flag(pps.cu_qp_delta)
    if pps.cu_qp_delta:
        bw.ue(pps.diff_cu_qp_delta_depth)
    bw.se(pps.cb_qp_offset)
    bw.se(pps.cr_qp_offset)
    bw.flag(pps.slice_chroma_qp_offsets)
    bw.flag(pps.weighted_pred)
    bw.flag(pps.weighted_bipred)
    bw.mark("transquant_bypass_enabled_flag")
    bw.flag(pps.transquant_bypass)
    bw.mark("tiles_enabled_flag")
    bw.flag(pps.tiles is not None)
    bw.mark("entropy_coding_sync_enabled_flag")
    bw.flag(pps.wpp)
    if pps.tiles is not None:
        tiles = pps.tiles
        bw.ue(tiles.cols - 1)
        bw.ue(tiles.rows - 1)
        bw.flag(tiles.uniform)
        if not tiles.uniform:
            for width in tiles.col_widths[:-1]:
                bw.ue(width - 1)
            for height in tiles.row_heights[:-1]:
                bw.ue(height - 1)
        bw.flag(tiles.loop_filter_across)
    bw.flag(pps.loop_filter_across_slices)
    bw.mark("deblocking_filter_control_present_flag")
    bw.flag(pps.deblocking_control)
    if pps.deblocking_control:
        bw.flag(pps.deblocking_override_enabled)
        bw.mark("pps_deblocking_filter_disabled_flag")
        bw.flag(pps.deblocking_disabled)
        if not pps.deblocking_disabled:
            bw.se(pps.beta_offset_div2)
            bw.se(pps.tc_offset_div2)
    bw.flag(pps.scaling_lists is not None)
    if pps.scaling_lists is not None:
        scaling_list_data(bw, pps.scaling_lists)
    bw.flag(pps.lists_modification)
    bw.ue(pps.log2_parallel_merge_level - 2)
    bw.flag(pps.slice_header_extension)
    extension = pps.range_extension
    bw.flag(extension is not None)
    if extension is not None:
        # pps_range_extension_flag alone, then pps_range_extension( ) without chroma QP offset lists
        bw.flag(True)
        bw.u(7, 0)
        if pps.transform_skip:
            bw.ue(extension.log2_max_transform_skip_block_size_minus2)
        bw.flag(extension.cross_component_prediction)
        bw.flag(False)
        bw.ue(extension.log2_sao_offset_scale_luma)
        bw.ue(extension.log2_sao_offset_scale_chroma)
    bw.trailing_bits()
    return bw.data()


def pred_weight_table(bw, weights, is_b):
    """weights: luma and chroma denominators, then per list a (luma, chroma) pair per entry, each None or the
    coded deltas (7.3.6.3)."""
    bw.ue(weights.luma_denom)
    bw.se(weights.chroma_denom - weights.luma_denom)
    for entries in weights.lists[:2 if is_b else 1]:
        for luma, _ in entries:
            bw.flag(luma is not None)
        for _, chroma in entries:
            bw.flag(chroma is not None)
        for luma, chroma in entries:
            if luma is not None:
                bw.se(luma[0])
                bw.se(luma[1])
            if chroma is not None:
                for weight, offset in chroma:
                    bw.se(weight)
                    bw.se(offset)


def slice_header(sps, pps, pic, sl, segment, entry_sizes):
    """Writes the slice segment header up to and including byte_alignment()."""
    bw = BitWriter()
    irap = 16 <= pic.nal_type <= 23
    bw.flag(segment.address == 0)
    if irap:
        bw.flag(pic.no_output_of_prior_pics)
    bw.ue(pps.pps_id)
    if segment.address != 0:
        if pps.dependent_slices:
            bw.flag(segment.dependent)
        bw.u(ceil_log2(sps.size_ctbs), segment.address)
    if not segment.dependent:
        for bit in sl.extra_bits:
            bw.u(1, bit)
        bw.ue(sl.slice_type)
        if pps.output_flag_present:
            bw.flag(pic.output_flag)
        if pic.nal_type not in (NAL_IDR_W_RADL, NAL_IDR_N_LP):
            bw.u(sps.log2_max_poc_lsb, pic.poc & ((1 << sps.log2_max_poc_lsb) - 1))
            bw.flag(pic.rps_sps_idx is not None)
            if pic.rps_sps_idx is None:
                st_ref_pic_set(bw, pic.rps, len(sps.st_rps), sps.st_rps, pic.rps_predict)
            elif len(sps.st_rps) > 1:
                bw.u(ceil_log2(len(sps.st_rps)), pic.rps_sps_idx)
            if sps.long_term_present:
                from_sps = [e for e in pic.lt if e.sps_idx is not None]
                coded = [e for e in pic.lt if e.sps_idx is None]
                if sps.lt_sps:
                    bw.ue(len(from_sps))
                bw.ue(len(coded))
                cycle = 0
                for i, entry in enumerate(from_sps + coded):
                    if i == len(from_sps):
                        cycle = 0
                    if entry.sps_idx is not None:
                        if len(sps.lt_sps) > 1:
                            bw.u(ceil_log2(len(sps.lt_sps)), entry.sps_idx)
                    else:
                        bw.u(sps.log2_max_poc_lsb, entry.lsb)
                        bw.flag(entry.used)
                    bw.flag(entry.msb_present)
                    if entry.msb_present:
                        # delta_poc_msb_cycle_lt accumulates within each group (7-52)
                        bw.ue(entry.msb_cycle - cycle)
                        cycle = entry.msb_cycle
            if sps.temporal_mvp:
                bw.flag(pic.temporal_mvp)
        if sps.sao:
            bw.flag(sl.sao_luma)
            bw.flag(sl.sao_chroma)
        if sl.slice_type != SLICE_I:
            is_b = sl.slice_type == SLICE_B
            override = (pic.num_ref_l0 != pps.num_ref_l0_default or pic.num_ref_override
                        or (is_b and pic.num_ref_l1 != pps.num_ref_l1_default))
            bw.flag(override)
            if override:
                bw.ue(pic.num_ref_l0 - 1)
                if is_b:
                    bw.ue(pic.num_ref_l1 - 1)
            if pps.lists_modification and pic.num_pic_total_curr > 1:
                lists = [pic.list_entries] + ([pic.list_entries_l1] if is_b else [])
                for entries in lists:
                    bw.flag(entries is not None)
                    if entries is not None:
                        for entry in entries:
                            bw.u(ceil_log2(pic.num_pic_total_curr), entry)
            if is_b:
                bw.flag(pic.mvd_l1_zero)
            if pps.cabac_init_present:
                bw.flag(sl.cabac_init_flag)
            if pic.temporal_mvp:
                if is_b:
                    bw.flag(pic.collocated_from_l0)
                count = pic.num_ref_l0 if (pic.collocated_from_l0 or not is_b) else pic.num_ref_l1
                if count > 1:
                    bw.ue(pic.collocated_ref_idx)
            if (pps.weighted_pred and not is_b) or (pps.weighted_bipred and is_b):
                pred_weight_table(bw, pic.weights, is_b)
            bw.ue(5 - pic.max_merge_cand)
        bw.se(sl.qp_delta)
        if pps.slice_chroma_qp_offsets:
            bw.se(sl.cb_qp_offset)
            bw.se(sl.cr_qp_offset)
        if pps.deblocking_override_enabled:
            bw.flag(sl.deblocking_override)
        if sl.deblocking_override:
            bw.flag(sl.deblocking_disabled)
            if not sl.deblocking_disabled:
                bw.se(sl.beta_offset_div2)
                bw.se(sl.tc_offset_div2)
        if pps.loop_filter_across_slices and (sl.sao_luma or sl.sao_chroma or not sl.deblocking_disabled):
            bw.flag(sl.loop_filter_across_slices)
    if pps.tiles is not None or pps.wpp:
        bw.ue(len(entry_sizes))
        if entry_sizes:
            bits = max(max(entry_sizes) - 1, 1).bit_length() + segment.offset_len_extra
            bw.ue(bits - 1)
            for size in entry_sizes:
                bw.u(bits, size - 1)
    if pps.slice_header_extension:
        bw.ue(len(sl.extension))
        for byte in sl.extension:
            bw.u(8, byte)
    bw.trailing_bits()
    return bw.data()
