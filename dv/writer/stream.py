"""Parameter-set defaults, picture and slice plans, and assembly of the Annex B stream."""

import copy
from types import SimpleNamespace as NS

from bits import BitWriter, nal_unit
from params import (NAL_AUD, NAL_BLA_N_LP, NAL_BLA_W_LP, NAL_EOS, NAL_IDR_N_LP, NAL_IDR_W_RADL, NAL_PPS, NAL_SPS,
                    NAL_TRAIL_R, NAL_VPS, SLICE_B, SLICE_I, SLICE_P, aud_rbsp, pps_rbsp, prediction_flags, slice_header,
                    sps_rbsp, vps_rbsp)
from picture import Geometry, PictureCoder


def default_sps(**fields):
    sps = NS(vps_id=0, sps_id=0, width=64, height=64, conf_window=None, bit_depth_luma=8,
             bit_depth_chroma=8, level_idc=93, log2_max_poc_lsb=8, max_dec_pic_buffering_minus1=4,
             max_num_reorder=0, max_latency_increase_plus1=0, log2_min_cb=3, log2_ctb=6, log2_min_tb=2,
             log2_max_tb=5, max_th_depth_inter=1, max_th_depth_intra=1, amp=False, sao=True, pcm=None,
             sub_layers=1, sub_layer_ptl=[], sub_layer_ordering_present=True, temporal_id_nesting=True,
             vui=None, st_rps=[], st_rps_predict={}, scaling_list_enabled=False, scaling_lists=None,
             long_term_present=False, lt_sps=[], temporal_mvp=False, strong_intra=True)
    for name, value in fields.items():
        setattr(sps, name, value)
    if not hasattr(sps, "sub_layer_info"):
        sps.sub_layer_info = [(sps.max_dec_pic_buffering_minus1, sps.max_num_reorder,
                               sps.max_latency_increase_plus1)] * sps.sub_layers
    sps.size_ctbs = (-(-sps.width >> sps.log2_ctb)) * (-(-sps.height >> sps.log2_ctb))
    return sps


def default_pps(**fields):
    pps = NS(pps_id=0, sps_id=0, dependent_slices=False, output_flag_present=False, num_extra_bits=0,
             sign_hiding=False, cabac_init_present=False, num_ref_l0_default=1, num_ref_l1_default=1,
             init_qp=30, constrained_intra=False, transform_skip=False, cu_qp_delta=False, weighted_pred=False,
             weighted_bipred=False,
             diff_cu_qp_delta_depth=0, cb_qp_offset=0, cr_qp_offset=0, slice_chroma_qp_offsets=False,
             transquant_bypass=False, tiles=None, wpp=False, loop_filter_across_slices=True,
             deblocking_control=False, deblocking_override_enabled=False, deblocking_disabled=False,
             beta_offset_div2=0, tc_offset_div2=0, scaling_lists=None, lists_modification=False,
             log2_parallel_merge_level=2,
             slice_header_extension=False, range_extension=None)
    for name, value in fields.items():
        setattr(pps, name, value)
    return pps


def random_vui(rng):
    def maybe(p, value):
        return value if rng.random() < p else None
    hrd = NS(nal=rng.random() < 0.7, vcl=rng.random() < 0.5, sub_pic=rng.random() < 0.5,
             tick_divisor_minus2=rng.randint(0, 255), du_delay_length_minus1=rng.randint(0, 31),
             sub_pic_in_sei=rng.random() < 0.5, du_output_delay_length_minus1=rng.randint(0, 31),
             bit_rate_scale=rng.randint(0, 15), cpb_size_scale=rng.randint(0, 15),
             cpb_size_du_scale=rng.randint(0, 15),
             delay_lengths_minus1=[rng.randint(0, 31) for _ in range(3)], fixed_general=rng.random() < 0.5,
             fixed_within_cvs=rng.random() < 0.5, elemental_duration_minus1=rng.randint(0, 2047),
             low_delay=rng.random() < 0.3,
             cpbs=[(rng.randint(0, 5000), rng.randint(0, 5000), rng.randint(0, 5000), rng.randint(0, 5000),
                    rng.random() < 0.5) for _ in range(rng.randint(1, 3))])
    if hrd.fixed_general:
        hrd.fixed_within_cvs = True
    if hrd.fixed_within_cvs:
        hrd.low_delay = False
    if hrd.low_delay:
        hrd.cpbs = hrd.cpbs[:1]
    return NS(aspect_ratio=maybe(0.7, rng.choice(((1, 0, 0), (13, 0, 0), (255, rng.randint(1, 65535),
                                                                              rng.randint(1, 65535))))),
              overscan=maybe(0.5, rng.random() < 0.5),
              signal=maybe(0.7, (rng.randint(0, 5), rng.random() < 0.5,
                                 maybe(0.7, (rng.choice((1, 2, 9)), rng.choice((1, 2, 14, 16)),
                                             rng.choice((1, 2, 9)))))),
              chroma_loc=maybe(0.5, (rng.randint(0, 5), rng.randint(0, 5))),
              neutral_chroma=False, display_window=None,
              timing=maybe(0.8, (rng.randint(1, 1001), rng.randint(1, 60000), maybe(0.5, rng.randint(0, 3)))),
              hrd=maybe(0.7, hrd), restriction=rng.random() < 0.6, restricted_lists=rng.random() < 0.5)


def random_scaling_lists(rng):
    lists = []
    for size_id in range(4):
        row = {}
        for matrix_id in range(0, 6, 3 if size_id == 3 else 1):
            step = 3 if size_id == 3 else 1
            if matrix_id > 0 and rng.random() < 0.3:
                row[matrix_id] = ("copy", rng.randint(0, matrix_id // step))
            else:
                count = min(64, 1 << (4 + (size_id << 1)))
                low, high = rng.choice(((1, 255), (8, 40), (16, 16), (4, 90)))
                values = [rng.randint(low, high) for _ in range(count)]
                row[matrix_id] = ("coded", rng.randint(low, high), values)
        lists.append(row)
    return lists


def default_draw(**fields):
    draw = NS(p_split=[0.7, 0.5, 0.4, 0.3], p_nxn=0.3, p_bypass=0.0, p_pcm=0.0, p_pcm_zero=0.0,
              p_tskip=0.3, p_cbf_luma=0.6, p_cbf_chroma=0.4, p_split_tu=0.4, density=0.3,
              last_power=3.0, max_level=200, p_skip=0.3, p_merge=0.4, p_intra_in_p=0.1, mvd_max=300,
              p_root_cbf=0.7, p_sao=0.7, p_sao_merge=0.3, p_large=0.0, break_rule=None, broken=False)
    for name, value in fields.items():
        setattr(draw, name, value)
    return draw


# MaxLumaPs of the levels of Table A.8
MAX_LUMA_PS = {30: 36864, 60: 122880, 63: 245760, 90: 552960, 93: 983040, 120: 2228224, 123: 2228224,
               150: 8912896, 153: 8912896, 156: 8912896, 180: 35651584, 183: 35651584, 186: 35651584,
               255: 35651584}


def check_limits(sps):
    """Raises ValueError when the SPS breaks a limit of its level (A.4.2, Table A.8) or of sub-layer ordering."""
    max_luma = MAX_LUMA_PS.get(sps.level_idc)
    if max_luma is None:
        raise ValueError("level_idc %d is no level" % sps.level_idc)
    size = sps.width * sps.height
    if size > max_luma or max(sps.width, sps.height) ** 2 > 8 * max_luma:
        raise ValueError("%d x %d beyond level %d" % (sps.width, sps.height, sps.level_idc))
    dpb = 16 if size <= max_luma >> 2 else 12 if size <= max_luma >> 1 else 8 if size <= (3 * max_luma) >> 2 else 6
    for dpb_minus1, reorder, _ in sps.sub_layer_info:
        if dpb_minus1 + 1 > dpb or reorder > dpb_minus1:
            raise ValueError("sub-layer ordering %d %d beyond MaxDpbSize %d" % (dpb_minus1, reorder, dpb))
    for rps in sps.st_rps:
        if len(rps) > sps.sub_layer_info[-1][0]:
            raise ValueError("an RPS of the SPS larger than sps_max_dec_pic_buffering_minus1")
    if sps.pcm is not None and sps.pcm.log2_min < min(sps.log2_min_cb, 5):
        raise ValueError("PCM blocks smaller than the minimum coding block")


def tiles(cols, rows, uniform=True, col_widths=(), row_heights=(), across=True):
    return NS(cols=cols, rows=rows, uniform=uniform, col_widths=list(col_widths),
              row_heights=list(row_heights), loop_filter_across=across)


def plan_pictures(rng, sps, count, inter=False, max_refs=2, long_term=False, list_mod=False,
                  idr_at=(), output_off=(), no_output_prior_at=(), pps_ids=(0,), sub_layers=1):
    """Picture types, POCs and reference picture sets. The DPB holds exactly the pictures of the last RPS."""
    pictures = []
    dpb = []
    poc = 0
    idr_poc = 0
    for n in range(count):
        pic = NS(index=n, rps=[], rps_sps_idx=None, rps_predict=None, lt=[], temporal_mvp=False, num_ref_l0=1,
                 num_ref_l1=1, num_ref_override=False, list_entries=None, list_entries_l1=None, mvd_l1_zero=False,
                 collocated_from_l0=True, collocated_ref_idx=0, max_merge_cand=5,
                 num_pic_total_curr=0, output_flag=n not in output_off,
                 no_output_of_prior_pics=n in no_output_prior_at, pps_id=pps_ids[n % len(pps_ids)],
                 temporal_id=0)
        if n == 0 or n in idr_at:
            poc = 0
            idr_poc = 0
            dpb = []
            pic.nal_type = NAL_IDR_W_RADL
            pic.slice_type = SLICE_I
        else:
            poc += 1
            pic.nal_type = NAL_TRAIL_R
            pic.slice_type = SLICE_P if inter else SLICE_I
            if sub_layers > 1 and n % 2:
                # odd pictures sit in the upper sub-layers and are never referenced (TRAIL_N, TSA_N, STSA_N)
                pic.temporal_id = 1 + (n // 2) % (sub_layers - 1)
                pic.nal_type = rng.choice((0, 2, 4))
        pic.poc = poc
        if pic.nal_type != NAL_IDR_W_RADL:
            lt_ready = long_term and poc >= 3 and any(p == idr_poc for p, _ in dpb)
            short = sorted((p for p, is_lt in dpb if not is_lt and not (lt_ready and p == idr_poc)),
                           reverse=True)
            keep = short[:max_refs]
            pic.rps = [(p - poc, rng.random() < 0.8) for p in keep]
            if lt_ready:
                msb_present = rng.random() < 0.5
                idr_lsb = idr_poc & ((1 << sps.log2_max_poc_lsb) - 1)
                sps_match = [i for i, (lsb, _) in enumerate(sps.lt_sps) if lsb == idr_lsb]
                entry = NS(lsb=0, used=rng.random() < 0.7, msb_present=msb_present,
                           msb_cycle=poc >> sps.log2_max_poc_lsb, sps_idx=None)
                if sps_match and rng.random() < 0.5:
                    entry.sps_idx = rng.choice(sps_match)
                    entry.used = sps.lt_sps[entry.sps_idx][1]
                pic.lt = [entry]
            if pic.slice_type == SLICE_P and not any(u for _, u in pic.rps) and not any(e.used for e in pic.lt):
                if pic.rps:
                    pic.rps[0] = (pic.rps[0][0], True)
                else:
                    pic.lt[0].used = True
                    pic.lt[0].sps_idx = None
            for i, rps in enumerate(sps.st_rps):
                if rps == pic.rps and rng.random() < 0.7:
                    pic.rps_sps_idx = i
            if pic.rps_sps_idx is None and sps.st_rps and rng.random() < 0.5:
                # inter RPS prediction in the slice header from any SPS set that can express this one
                options = [(len(sps.st_rps) - i, d) for i, ref in enumerate(sps.st_rps)
                           for d in (-3, -2, -1, 1, 2) if prediction_flags(ref, d, pic.rps) is not None]
                if options:
                    pic.rps_predict = rng.choice(options)
            pic.num_pic_total_curr = sum(1 for _, u in pic.rps if u) + sum(1 for e in pic.lt if e.used)
            dpb = [(poc + d, False) for d, _ in pic.rps] + [(idr_poc, True) for _ in pic.lt]
        if pic.slice_type == SLICE_P:
            pic.num_ref_l0 = rng.randint(1, min(pic.num_pic_total_curr + 1, 4))
            pic.num_ref_override = rng.random() < 0.3
            if list_mod and pic.num_pic_total_curr > 1 and rng.random() < 0.7:
                pic.list_entries = [rng.randint(0, pic.num_pic_total_curr - 1) for _ in range(pic.num_ref_l0)]
            pic.temporal_mvp = sps.temporal_mvp and rng.random() < 0.7
            pic.collocated_ref_idx = rng.randint(0, pic.num_ref_l0 - 1)
            pic.max_merge_cand = rng.randint(1, 5)
        elif pic.nal_type != NAL_IDR_W_RADL:
            pic.temporal_mvp = sps.temporal_mvp and rng.random() < 0.5
        if pic.temporal_id == 0:
            dpb.append((poc, False))
        pictures.append(pic)
    return pictures


def draw_weights(rng, sps, pic):
    """Random explicit weights over the whole legal range of 7.4.7.3 (high_precision_offsets_enabled_flag 0)."""
    def entry():
        luma = chroma = None
        if rng.random() < 0.7:
            luma = (rng.randint(-128, 127), rng.randint(-128, 127))
        if rng.random() < 0.6:
            chroma = [(rng.randint(-128, 127), rng.randint(-512, 511)) for _ in range(2)]
        return luma, chroma
    luma_denom = rng.randint(0, 7)
    return NS(luma_denom=luma_denom, chroma_denom=rng.randint(0, 7),
              lists=[[entry() for _ in range(pic.num_ref_l0)], [entry() for _ in range(pic.num_ref_l1)]])


def plan_b_pictures(rng, sps, count, max_refs=3, list_mod=False, pps_ids=(0,), p_p=0.25):
    """B pictures coded out of output order: POC 0, 2, 1, 4, 3, ... Each RPS keeps the nearest pictures."""
    order = [0]
    k = 1
    while len(order) < count:
        order += [2 * k, 2 * k - 1]
        k += 1
    pictures = []
    dpb = []
    for n, poc in enumerate(order[:count]):
        pic = NS(index=n, poc=poc, rps=[], rps_sps_idx=None, rps_predict=None, lt=[], temporal_mvp=False,
                 num_ref_l0=1, num_ref_l1=1, num_ref_override=False, list_entries=None, list_entries_l1=None,
                 mvd_l1_zero=False, collocated_from_l0=True, collocated_ref_idx=0, max_merge_cand=5,
                 num_pic_total_curr=0, output_flag=True, no_output_of_prior_pics=False,
                 pps_id=pps_ids[n % len(pps_ids)], temporal_id=0)
        if n == 0:
            pic.nal_type = NAL_IDR_W_RADL
            pic.slice_type = SLICE_I
        else:
            pic.nal_type = NAL_TRAIL_R
            pic.slice_type = SLICE_P if rng.random() < p_p else SLICE_B
            keep = sorted(dpb, key=lambda q: (abs(q - poc), q))[:max_refs]
            negative = sorted((q - poc for q in keep if q < poc), reverse=True)
            positive = sorted(q - poc for q in keep if q > poc)
            pic.rps = [(d, rng.random() < 0.8) for d in negative + positive]
            if not any(u for _, u in pic.rps):
                pic.rps[0] = (pic.rps[0][0], True)
            for i, rps in enumerate(sps.st_rps):
                if rps == pic.rps and rng.random() < 0.7:
                    pic.rps_sps_idx = i
            pic.num_pic_total_curr = sum(1 for _, u in pic.rps if u)
            total = pic.num_pic_total_curr
            pic.num_ref_l0 = rng.randint(1, min(total + 1, 4))
            pic.num_ref_l1 = rng.randint(1, min(total + 1, 4))
            pic.num_ref_override = rng.random() < 0.3
            if list_mod and total > 1:
                if rng.random() < 0.6:
                    pic.list_entries = [rng.randint(0, total - 1) for _ in range(pic.num_ref_l0)]
                if rng.random() < 0.6:
                    pic.list_entries_l1 = [rng.randint(0, total - 1) for _ in range(pic.num_ref_l1)]
            pic.mvd_l1_zero = pic.slice_type == SLICE_B and rng.random() < 0.4
            pic.temporal_mvp = sps.temporal_mvp and rng.random() < 0.7
            pic.collocated_from_l0 = pic.slice_type == SLICE_P or rng.random() < 0.5
            count_ref = pic.num_ref_l0 if pic.collocated_from_l0 else pic.num_ref_l1
            pic.collocated_ref_idx = rng.randint(0, count_ref - 1)
            pic.max_merge_cand = rng.randint(1, 5)
            dpb = [poc + d for d, _ in pic.rps]
        dpb.append(poc)
        pictures.append(pic)
    return pictures


def derive_poc(lsb, prev_tid0_poc, max_lsb):
    """PicOrderCntVal of 8.3.1 from slice_pic_order_cnt_lsb and the POC of prevTid0Pic."""
    prev_lsb = prev_tid0_poc & (max_lsb - 1)
    msb = prev_tid0_poc - prev_lsb
    if lsb < prev_lsb and prev_lsb - lsb >= max_lsb // 2:
        msb += max_lsb
    elif lsb > prev_lsb and lsb - prev_lsb > max_lsb // 2:
        msb -= max_lsb
    return msb + lsb


def may_be_prev_tid0(pic):
    """TemporalId 0 and neither a RASL, a RADL nor a sub-layer non-reference picture."""
    return pic.temporal_id == 0 and not 6 <= pic.nal_type <= 9 and not (pic.nal_type <= 14 and pic.nal_type % 2 == 0)


def plan_coded_order(rng, sps, entries, pps_ids=(0,)):
    """Pictures in decoding order from (POC, nal_unit_type, TemporalId, reference POCs) entries after one IDR
    picture. Each RPS holds the pictures that the current or a later picture references. Raises ValueError when a
    POC does not follow from its LSBs and prevTid0Pic, or when the current picture, prevTid0Pic and the RPS span
    MaxPicOrderCntLsb / 2 or more (8.3.1). A BLA picture has the POC of its LSBs and empties the DPB, so no later
    picture may reference one decoded before it."""
    max_lsb = 1 << sps.log2_max_poc_lsb
    pictures = []
    prev_tid0_poc = 0
    first = 0
    for n, (poc, nal_type, temporal_id, refs) in enumerate(entries):
        pic = NS(index=n, poc=poc, nal_type=nal_type, temporal_id=temporal_id, rps=[], rps_sps_idx=None,
                 rps_predict=None, lt=[], temporal_mvp=False, num_ref_l0=1, num_ref_l1=1, num_ref_override=False,
                 list_entries=None, list_entries_l1=None, mvd_l1_zero=False, collocated_from_l0=True,
                 collocated_ref_idx=0, max_merge_cand=5, num_pic_total_curr=0, output_flag=True,
                 no_output_of_prior_pics=False, pps_id=pps_ids[n % len(pps_ids)], slice_type=SLICE_I)
        bla = NAL_BLA_W_LP <= nal_type <= NAL_BLA_N_LP
        if bla:
            first = n
        end = next((k for k in range(n + 1, len(entries)) if NAL_BLA_W_LP <= entries[k][1] <= NAL_BLA_N_LP),
                   len(entries))
        earlier = {e[0] for e in entries[first:n]}
        later_refs = {q for e in entries[n:end] for q in e[3]}
        if not set(refs) <= earlier:
            raise ValueError("picture %d references a picture outside its DPB (later, or before a BLA picture)" % poc)
        if n == 0:
            if nal_type != NAL_IDR_W_RADL or poc != 0:
                raise ValueError("the plan must start with an IDR picture")
        elif 16 <= nal_type <= 23 and (refs or nal_type in (NAL_IDR_W_RADL, NAL_IDR_N_LP)):
            raise ValueError("IRAP picture %d after the first picture must be a CRA or BLA picture without references"
                             % poc)
        elif bla:
            if poc != poc & (max_lsb - 1):
                raise ValueError("BLA picture %d has another POC than its slice_pic_order_cnt_lsb" % poc)
        else:
            if derive_poc(poc & (max_lsb - 1), prev_tid0_poc, max_lsb) != poc:
                raise ValueError("POC %d does not follow from prevTid0Pic %d" % (poc, prev_tid0_poc))
            kept = sorted(earlier & later_refs)
            span = [poc, prev_tid0_poc] + kept
            if max(span) - min(span) >= max_lsb // 2:
                raise ValueError("POC %d spans %d with prevTid0Pic and its RPS" % (poc, max(span) - min(span)))
            negative = sorted((q - poc for q in kept if q < poc), reverse=True)
            positive = sorted(q - poc for q in kept if q > poc)
            pic.rps = [(d, poc + d in refs) for d in negative + positive]
            pic.temporal_mvp = sps.temporal_mvp
        if refs:
            total = pic.num_pic_total_curr = len(refs)
            pic.slice_type = SLICE_B if max(refs) > poc or rng.random() < 0.5 else SLICE_P
            pic.num_ref_l0 = rng.randint(1, min(total + 1, 4))
            pic.num_ref_l1 = rng.randint(1, min(total + 1, 4))
            pic.num_ref_override = rng.random() < 0.3
            pic.mvd_l1_zero = pic.slice_type == SLICE_B and rng.random() < 0.4
            pic.collocated_from_l0 = pic.slice_type == SLICE_P or rng.random() < 0.5
            count_ref = pic.num_ref_l0 if pic.collocated_from_l0 else pic.num_ref_l1
            pic.collocated_ref_idx = rng.randint(0, count_ref - 1)
            pic.max_merge_cand = rng.randint(1, 5)
        if may_be_prev_tid0(pic):
            prev_tid0_poc = poc
        pictures.append(pic)
    return pictures


def plan_segments(rng, geo, pps, p_cut, p_dependent, p_inner=0.0, starts=None):
    """Slice segments as (first CTB in raster scan, dependent, end in tile scan), obeying 6.3.1 and 7.4.7.1.
    Fixed starts (tile scan) give independent slices there and draw nothing, for pictures without tiles or WPP."""
    size = geo.size_ctbs
    cuts = {0: False}
    if starts is not None:
        cuts = {ts: False for ts in starts}
    elif pps.tiles is not None:
        starts = sorted(geo.tile_starts)
        for k, ts in enumerate(starts):
            end = starts[k + 1] if k + 1 < len(starts) else size
            inner = [t for t in range(ts + 1, end) if rng.random() < p_inner]
            if inner:
                cuts[ts] = False
                if end < size:
                    cuts[end] = False
                for t in inner:
                    cuts[t] = pps.dependent_slices and rng.random() < p_dependent
            elif ts > 0 and ts not in cuts and rng.random() < p_cut:
                cuts[ts] = pps.dependent_slices and rng.random() < p_dependent
    else:
        for ts in range(1, size):
            if rng.random() < p_cut:
                cuts[ts] = pps.dependent_slices and rng.random() < p_dependent
        if pps.wpp:
            # a slice or segment that starts inside a CTB row must end in that row
            width = geo.width_ctbs
            drawn, cuts = cuts, {0: False}
            slice_mid = segment_mid = False
            for ts in range(1, size):
                row_start = ts % width == 0
                if row_start and (slice_mid or segment_mid):
                    cuts[ts] = False if slice_mid else drawn.get(ts, pps.dependent_slices)
                elif ts in drawn:
                    cuts[ts] = drawn[ts]
                else:
                    continue
                if not cuts[ts]:
                    slice_mid = not row_start
                segment_mid = not row_start
    starts = sorted(cuts)
    segments = []
    for k, ts in enumerate(starts):
        end = starts[k + 1] if k + 1 < len(starts) else size
        segments.append(NS(address=geo.ts_to_rs[ts], dependent=cuts[ts], end=end,
                           offset_len_extra=rng.choice((0, 0, 0, 1, 5))))
    return segments


def draw_slice(rng, sps, pps, pic, address, options):
    qp_low = -6 * (sps.bit_depth_luma - 8)
    sl = NS(address=address, slice_type=pic.slice_type, cabac_init_flag=False,
            extra_bits=[rng.randint(0, 1) for _ in range(pps.num_extra_bits)],
            qp_delta=0, cb_qp_offset=0, cr_qp_offset=0, sao_luma=False, sao_chroma=False,
            deblocking_override=False, deblocking_disabled=pps.deblocking_disabled, beta_offset_div2=0,
            tc_offset_div2=0, loop_filter_across_slices=pps.loop_filter_across_slices, extension=[])
    if pic.slice_type == SLICE_P and rng.random() < options.get("p_i_slice", 0.0):
        sl.slice_type = SLICE_I
    if pps.cabac_init_present and sl.slice_type != SLICE_I:
        sl.cabac_init_flag = rng.random() < 0.5
    qp = min(max(pps.init_qp + rng.randint(-options.get("qp_spread", 4), options.get("qp_spread", 4)),
                 qp_low), 51)
    if options.get("qp_extremes") and rng.random() < 0.4:
        qp = rng.choice((qp_low, 51, 0, 45))
    sl.qp_delta = qp - pps.init_qp
    if pps.slice_chroma_qp_offsets:
        sl.cb_qp_offset = min(max(rng.randint(-12, 12), -12 - pps.cb_qp_offset), 12 - pps.cb_qp_offset)
        sl.cr_qp_offset = min(max(rng.randint(-12, 12), -12 - pps.cr_qp_offset), 12 - pps.cr_qp_offset)
    if sps.sao:
        p = options.get("p_sao_slice", 0.8)
        sl.sao_luma = rng.random() < p
        sl.sao_chroma = rng.random() < p
    if pps.deblocking_override_enabled:
        sl.deblocking_override = rng.random() < 0.6
        if sl.deblocking_override:
            sl.deblocking_disabled = rng.random() < 0.4
            if not sl.deblocking_disabled:
                sl.beta_offset_div2 = rng.randint(-6, 6)
                sl.tc_offset_div2 = rng.randint(-6, 6)
    if pps.loop_filter_across_slices:
        sl.loop_filter_across_slices = options.get("lf_across_all") or rng.random() < 0.5
    if options.get("no_chroma_sao"):
        sl.sao_chroma = False
    if pps.slice_header_extension:
        sl.extension = [rng.randint(0, 255) for _ in range(rng.randint(0, 4))]
    return sl


class StreamWriter:
    def __init__(self, rng):
        self.rng = rng
        self.out = bytearray()
        self.stats = {"pictures": 0, "slices": 0, "segments": 0, "substreams": 0, "substream_epb": 0}
        self.totals = {}
        self.pcm_trace = []
        self.output_frames = 0
        self.output_in_decoding_order = True
        self.unit_starts = []

    def sequence(self, sps, pps_list, pictures, draw, slice_options):
        if self.out and slice_options.get("end_of_sequence"):
            self.out += nal_unit(NAL_EOS, b"")
        self.unit_starts.append(len(self.out))
        if not slice_options.get("breaks_limits"):
            check_limits(sps)
        self.out += nal_unit(NAL_VPS, vps_rbsp(sps))
        self.out += nal_unit(NAL_SPS, sps_rbsp(sps))
        for pps in pps_list:
            self.out += nal_unit(NAL_PPS, pps_rbsp(pps))
        # parameter sets that break a rule on purpose, whole or cut short (cut_rbsp)
        for nal_type, rbsp in slice_options.get("extra_sets", ()):
            self.out += nal_unit(nal_type, rbsp)
        lost = slice_options.get("lost", {})
        by_id = {p.pps_id: p for p in pps_list}
        pocs = [pic.poc for pic in pictures]
        if (sps.max_num_reorder or sps.conf_window is not None or pocs != sorted(pocs)
                or any(pic.no_output_of_prior_pics for pic in pictures)):
            self.output_in_decoding_order = False
        # a picture lost whole leaves nothing, and the next picture joins the access unit in progress
        started = False
        for pic in pictures:
            lost_whole = lost.get(pic.index) == "all"
            if started and not lost_whole:
                self.unit_starts.append(len(self.out))
            started = started or not lost_whole
            sps_update = getattr(pic, "sps_update", None)
            if sps_update is not None:
                # the SPS sent again inside the sequence; later pictures are coded with it
                self.out += nal_unit(NAL_SPS, sps_rbsp(sps_update))
                sps = sps_update
            update = getattr(pic, "pps_update", None)
            if update is not None:
                # a PPS may change its contents between pictures of one sequence
                self.out += nal_unit(NAL_PPS, pps_rbsp(update))
                by_id[update.pps_id] = update
            self.picture(sps, by_id[pic.pps_id], pic, draw, slice_options, lost.get(pic.index, ()))

    def picture(self, sps, pps, pic, draw, options, lost=()):
        """Codes a picture; the segments whose index lost holds (or "all") are coded but not written."""
        rng = self.rng
        geo = Geometry(sps, pps)
        coder = PictureCoder(sps, pps, pic, draw, rng)
        segments = plan_segments(rng, geo, pps, options.get("p_cut", 0.0), options.get("p_dependent", 0.0),
                                 options.get("p_inner", 0.0), options.get("segment_starts"))
        if options.get("access_unit_delimiters") and lost != "all":
            types = {pic.slice_type} | ({SLICE_I} if options.get("p_i_slice") else set())
            self.out += nal_unit(NAL_AUD, aud_rbsp(types), pic.temporal_id)
        sl = None
        mid_pps = getattr(pic, "mid_pps", None)
        for index, seg in enumerate(segments):
            if mid_pps is not None and seg is not segments[0]:
                # a PPS with the picture's PPS id between two of its segments; the segments stay coded with the
                # PPS of the first one
                self.out += nal_unit(NAL_PPS, pps_rbsp(mid_pps))
            if not seg.dependent:
                sl = draw_slice(rng, sps, pps, pic, seg.address, options)
                self.stats["slices"] += 1
            data, sizes, epb = coder.code_segment(sl, seg, seg.end)
            if draw.break_rule == "entry_point" and not draw.broken and sizes:
                # the first substream declared one byte longer than it is
                sizes[0] += 1
                draw.broken = True
            header = slice_header(sps, pps, pic, sl, seg, sizes)
            if rng.random() < options.get("p_cabac_zero_words", 0.0):
                data += b"\x00\x00" * rng.randint(1, 3)
                self.stats["cabac_zero_words"] = self.stats.get("cabac_zero_words", 0) + 1
            if lost == "all" or index in lost:
                continue
            self.out += nal_unit(pic.nal_type, header + data, pic.temporal_id)
            self.stats["segments"] += 1
            self.stats["substreams"] += len(epb)
            if len(epb) > 1:
                self.stats["substream_epb"] += sum(epb)
        if pic.output_flag:
            for x, y, size, luma, cb, cr in coder.pcm_blocks:
                self.pcm_trace.append({
                    "frame": self.output_frames, "x": x, "y": y, "size": size,
                    "loop_filter_disabled": sps.pcm.loop_filter_disabled,
                    "shift_luma": sps.bit_depth_luma - sps.pcm.bit_depth_luma,
                    "shift_chroma": sps.bit_depth_chroma - sps.pcm.bit_depth_chroma,
                    "luma": luma, "cb": cb, "cr": cr})
            self.output_frames += 1
        self.stats["pictures"] += 1
        for name, value in coder.stats.items():
            self.totals[name] = self.totals.get(name, 0) + value

    def data(self):
        return bytes(self.out)

    def access_units(self):
        """Byte ranges of the access units, first and last plus one."""
        ends = self.unit_starts[1:] + [len(self.out)]
        return list(zip(self.unit_starts, ends))


def cut_rbsp(write, name, length):
    """The RBSP that write(bw) makes, cut at a byte boundary so that the unit ends inside the element name of
    length bits (the first missing bit lies in it), or None when no boundary falls there or the last byte kept is
    zero, which a decoder takes as trailing zero bytes."""
    bw = BitWriter()
    write(bw)
    rbsp = bw.data()
    start = bw.marks[name]
    keep = (start + 7) // 8
    if keep == 0 or 8 * keep >= start + length or rbsp[keep - 1] == 0:
        return None
    return rbsp[:keep]


def clone(ns, **fields):
    other = copy.deepcopy(ns)
    for name, value in fields.items():
        setattr(other, name, value)
    return other
