"""Stream profiles. Each one draws a family of features on top of plain defaults."""

import os
from types import SimpleNamespace as NS

from params import (NAL_BLA_W_LP, NAL_CRA, NAL_IDR_W_RADL, NAL_PPS, NAL_RADL_N, NAL_RADL_R, NAL_RASL_N, NAL_RASL_R,
                    NAL_SPS, NAL_STSA_N, NAL_TRAIL_N, NAL_TRAIL_R, NAL_TSA_N, NAL_VPS, SLICE_B, SLICE_I, SLICE_P,
                    pps_rbsp, sps_rbsp, vps_rbsp)
from stream import (clone, cut_rbsp, default_draw, default_pps, default_sps, derive_poc, draw_weights,
                    plan_b_pictures, plan_coded_order, plan_pictures, random_scaling_lists, random_vui, tiles)


def sequence(sps, pps_list, pictures, draw, **options):
    return NS(sps=sps, pps_list=pps_list, pictures=pictures, draw=draw, options=options)


def intra_basic(rng):
    sps = default_sps(width=rng.choice((64, 128)), height=64, log2_ctb=6, max_th_depth_intra=rng.randint(0, 3),
                      strong_intra=rng.random() < 0.5)
    pps = default_pps(init_qp=rng.randint(22, 36), sign_hiding=True, transform_skip=True,
                      cb_qp_offset=rng.randint(-4, 4), cr_qp_offset=rng.randint(-4, 4))
    pics = plan_pictures(rng, sps, 2)
    return [sequence(sps, [pps], pics, default_draw(), p_cabac_zero_words=0.5)]


def intra_main10(rng):
    sps = default_sps(width=72, height=40, log2_ctb=5, bit_depth_luma=10, bit_depth_chroma=10,
                      max_th_depth_intra=2)
    pps = default_pps(init_qp=rng.randint(14, 30), sign_hiding=rng.random() < 0.5, transform_skip=True)
    pics = plan_pictures(rng, sps, 2)
    return [sequence(sps, [pps], pics, default_draw(max_level=1500), qp_extremes=True, qp_spread=8)]


def ctb16(rng):
    sps = default_sps(width=72, height=56, log2_ctb=4, log2_min_cb=3, log2_max_tb=4, max_th_depth_intra=2,
                      max_th_depth_inter=2, amp=True)
    pps = default_pps(init_qp=30, sign_hiding=True, cu_qp_delta=True, diff_cu_qp_delta_depth=1)
    pics = plan_pictures(rng, sps, 3, inter=True)
    return [sequence(sps, [pps], pics, default_draw(p_split=[0.5, 0.4]), p_cut=0.05)]


def ctb32(rng):
    sps = default_sps(width=200, height=120, log2_ctb=5, log2_min_cb=3, log2_max_tb=5, max_th_depth_intra=1,
                      max_th_depth_inter=0, amp=True)
    pps = default_pps(init_qp=32, transform_skip=True)
    pics = plan_pictures(rng, sps, 3, inter=True)
    return [sequence(sps, [pps], pics, default_draw(p_split=[0.6, 0.5, 0.4], density=0.15))]


def minmax_tu(rng):
    small = default_sps(width=96, height=64, log2_ctb=5, log2_min_cb=3, log2_min_tb=2, log2_max_tb=5,
                        max_th_depth_intra=3, max_th_depth_inter=3)
    large = default_sps(sps_id=1, width=96, height=64, log2_ctb=6, log2_min_cb=4, log2_min_tb=3, log2_max_tb=3,
                        max_th_depth_intra=0, max_th_depth_inter=0)
    pps0 = default_pps(init_qp=30, transform_skip=True)
    pps1 = default_pps(pps_id=1, sps_id=1, init_qp=30)
    return [sequence(small, [pps0], plan_pictures(rng, small, 2, inter=True), default_draw(p_split_tu=0.6)),
            sequence(large, [pps1], plan_pictures(rng, large, 2, inter=True, pps_ids=(1,)),
                     default_draw(density=0.2))]


def tiles_uniform(rng):
    sps = default_sps(width=544, height=144, log2_ctb=5, level_idc=120, pcm=NS(
        bit_depth_luma=8, bit_depth_chroma=8, log2_min=3, log2_max=4, loop_filter_disabled=False))
    across = default_pps(init_qp=34, tiles=tiles(2, 2, across=True), sign_hiding=True)
    apart = clone(across, pps_id=1, tiles=tiles(2, 2, across=False))
    pics = plan_pictures(rng, sps, 3, inter=True, pps_ids=(0, 1))
    draw = default_draw(density=0.08, last_power=5.0, p_split=[0.5, 0.4, 0.3], p_pcm=0.02, p_pcm_zero=0.8)
    return [sequence(sps, [across, apart], pics, draw, p_cut=0.2)]


def tiles_explicit(rng):
    sps = default_sps(width=576, height=192, log2_ctb=5, level_idc=120, pcm=NS(
        bit_depth_luma=8, bit_depth_chroma=8, log2_min=3, log2_max=5, loop_filter_disabled=False))
    across = default_pps(init_qp=34, tiles=tiles(2, 3, uniform=False, col_widths=[8, 10], row_heights=[2, 2, 2],
                                                 across=True), dependent_slices=True)
    apart = clone(across, pps_id=1, tiles=tiles(2, 3, uniform=False, col_widths=[10, 8], row_heights=[2, 2, 2],
                                                across=False))
    pics = plan_pictures(rng, sps, 2, pps_ids=(0, 1))
    draw = default_draw(density=0.04, last_power=6.0, p_pcm=0.04, p_pcm_zero=0.7, p_split=[0.4, 0.4, 0.3],
                        p_cbf_luma=0.4, p_cbf_chroma=0.25)
    return [sequence(sps, [across, apart], pics, draw, p_cut=0.3, p_inner=0.015, p_dependent=0.5)]


def wpp(rng):
    sps = default_sps(width=160, height=96, log2_ctb=5, pcm=NS(
        bit_depth_luma=7, bit_depth_chroma=6, log2_min=3, log2_max=4, loop_filter_disabled=True))
    pps = default_pps(init_qp=32, wpp=True, dependent_slices=True, sign_hiding=True)
    pics = plan_pictures(rng, sps, 3, inter=True)
    draw = default_draw(p_pcm=0.1, p_pcm_zero=0.8, density=0.2)
    return [sequence(sps, [pps], pics, draw, p_cut=0.08, p_dependent=0.6)]


def wpp_narrow(rng):
    sps = default_sps(width=32, height=96, log2_ctb=5)
    pps = default_pps(init_qp=30, wpp=True, dependent_slices=True)
    pics = plan_pictures(rng, sps, 3, inter=True)
    return [sequence(sps, [pps], pics, default_draw(), p_cut=0.3, p_dependent=0.5)]


def slices_dependent(rng):
    sps = default_sps(width=128, height=96, log2_ctb=4, log2_max_tb=4)
    pps = default_pps(init_qp=30, dependent_slices=True, num_extra_bits=2, cabac_init_present=True,
                      slice_chroma_qp_offsets=True, deblocking_control=True, deblocking_override_enabled=True)
    pics = plan_pictures(rng, sps, 3, inter=True)
    return [sequence(sps, [pps], pics, default_draw(), p_cut=0.08, p_dependent=0.5, p_i_slice=0.3,
                     p_cabac_zero_words=0.3)]


def pcm_bypass(rng):
    seqs = []
    for sps_id, loop_filter_disabled in ((0, False), (1, True)):
        sps = default_sps(sps_id=sps_id, width=96, height=64, log2_ctb=5, pcm=NS(
            bit_depth_luma=rng.randint(5, 8), bit_depth_chroma=rng.randint(5, 8), log2_min=3, log2_max=5,
            loop_filter_disabled=loop_filter_disabled))
        pps = default_pps(pps_id=sps_id, sps_id=sps_id, init_qp=30, transquant_bypass=True, sign_hiding=True,
                          transform_skip=True)
        pics = plan_pictures(rng, sps, 2, inter=True, pps_ids=(sps_id,))
        draw = default_draw(p_pcm=0.25, p_bypass=0.3, max_level=60)
        seqs.append(sequence(sps, [pps], pics, draw, end_of_sequence=True, access_unit_delimiters=True))
    return seqs


def qp_delta(rng):
    sps = default_sps(width=128, height=64, log2_ctb=6, log2_min_cb=3, bit_depth_luma=10, bit_depth_chroma=10)
    pps_list = [default_pps(pps_id=d, init_qp=30, cu_qp_delta=True, diff_cu_qp_delta_depth=d,
                            cb_qp_offset=rng.randint(-12, 12), cr_qp_offset=rng.randint(-12, 12),
                            slice_chroma_qp_offsets=True) for d in range(4)]
    pics = plan_pictures(rng, sps, 4, pps_ids=(0, 1, 2, 3))
    return [sequence(sps, pps_list, pics, default_draw(density=0.2), qp_spread=10, qp_extremes=True)]


def deblock_sao(rng):
    sps = default_sps(width=96, height=64, log2_ctb=5)
    variants = [
        dict(deblocking_control=False),
        dict(deblocking_control=True, deblocking_override_enabled=False, deblocking_disabled=True),
        dict(deblocking_control=True, deblocking_override_enabled=True, deblocking_disabled=False,
             beta_offset_div2=rng.randint(-6, 6), tc_offset_div2=rng.randint(-6, 6)),
        dict(deblocking_control=True, deblocking_override_enabled=True, deblocking_disabled=True,
             loop_filter_across_slices=False),
    ]
    pps_list = [default_pps(pps_id=i, init_qp=rng.randint(26, 40), **v) for i, v in enumerate(variants)]
    pics = plan_pictures(rng, sps, 4, inter=True, pps_ids=(0, 1, 2, 3))
    return [sequence(sps, pps_list, pics, default_draw(p_sao=0.9), p_cut=0.1, p_sao_slice=0.7)]


def output_flags(rng):
    sps = default_sps(width=80, height=48, log2_ctb=4, log2_max_tb=4, conf_window=(1, 3, 0, 2),
                      max_num_reorder=2, max_latency_increase_plus1=3, vui=random_vui(rng))
    pps = default_pps(init_qp=32, output_flag_present=True, num_extra_bits=1, slice_header_extension=True)
    pics = plan_pictures(rng, sps, 6, inter=True, idr_at=(3,), output_off=(1, 4), no_output_prior_at=(3,))
    return [sequence(sps, [pps], pics, default_draw(), p_cut=0.1)]


def conf_window(rng):
    sps = default_sps(width=104, height=72, log2_ctb=5, conf_window=(rng.randint(0, 4), rng.randint(0, 4),
                                                                    rng.randint(0, 4), rng.randint(0, 4)),
                      vui=random_vui(rng))
    pps = default_pps(init_qp=30)
    pics = plan_pictures(rng, sps, 2, inter=True)
    return [sequence(sps, [pps], pics, default_draw())]


def inter_basic(rng):
    sps = default_sps(width=128, height=64, log2_ctb=5, amp=True, temporal_mvp=True,
                      st_rps=[[(-1, True)], [(-1, True), (-2, True)], [(-1, True), (-2, False), (-3, True)]],
                      st_rps_predict={1: (1, -1), 2: (1, -1)})
    pps = default_pps(init_qp=30, num_ref_l0_default=2, cabac_init_present=True,
                      log2_parallel_merge_level=rng.randint(2, 4), constrained_intra=rng.random() < 0.5)
    pics = plan_pictures(rng, sps, 5, inter=True, max_refs=3)
    return [sequence(sps, [pps], pics, default_draw(p_skip=0.3, p_intra_in_p=0.15))]


def inter_ltr(rng):
    sps = default_sps(width=96, height=64, log2_ctb=5, temporal_mvp=True, long_term_present=True,
                      lt_sps=[(0, True), (0, False), (7, True)], log2_max_poc_lsb=4,
                      st_rps=[[(-1, True)]])
    pps = default_pps(init_qp=30, lists_modification=True, num_ref_l0_default=2)
    pics = plan_pictures(rng, sps, 7, inter=True, max_refs=2, long_term=True, list_mod=True)
    return [sequence(sps, [pps], pics, default_draw())]


def inter_b(rng):
    sps = default_sps(width=96, height=64, log2_ctb=5, amp=True, temporal_mvp=True, max_num_reorder=1,
                      st_rps=[[(-1, True), (1, True)], [(-1, True), (-2, True), (-3, True)]],
                      st_rps_predict={1: (1, -2)})
    pps = default_pps(init_qp=30, num_ref_l0_default=2, num_ref_l1_default=2, cabac_init_present=True,
                      lists_modification=True)
    pics = plan_b_pictures(rng, sps, 7, list_mod=True)
    draw = default_draw(p_skip=0.25, p_intra_in_p=0.1, p_split=[0.6, 0.5, 0.4])
    return [sequence(sps, [pps], pics, draw, p_cut=0.05)]


def weighted(rng):
    sps = default_sps(width=64, height=64, log2_ctb=5, max_num_reorder=1, bit_depth_luma=10, bit_depth_chroma=10)
    pps = default_pps(init_qp=30, weighted_pred=True, weighted_bipred=True, num_ref_l0_default=2)
    pics = plan_b_pictures(rng, sps, 5, p_p=0.4)
    for pic in pics:
        pic.weights = draw_weights(rng, sps, pic)
    return [sequence(sps, [pps], pics, default_draw(p_skip=0.2))]


def scaling_lists(rng):
    sps = default_sps(width=96, height=64, log2_ctb=5, scaling_list_enabled=True,
                      scaling_lists=random_scaling_lists(rng))
    default_lists = clone(sps, sps_id=1, scaling_lists=None)
    pps_list = [default_pps(init_qp=30, transform_skip=True),
                default_pps(pps_id=1, init_qp=28, transform_skip=True, scaling_lists=random_scaling_lists(rng))]
    pps_default = [default_pps(pps_id=2, sps_id=1, init_qp=30, transform_skip=True)]
    return [sequence(sps, pps_list, plan_pictures(rng, sps, 3, inter=True, pps_ids=(0, 1)), default_draw()),
            sequence(default_lists, pps_default, plan_pictures(rng, sps, 2, inter=True, pps_ids=(2,)),
                     default_draw())]


def sub_layers(rng):
    layers = 3
    info = [(2, 0, 0), (3, 0, 2), (3, 1, 3)]
    sps = default_sps(width=64, height=48, log2_ctb=4, log2_max_tb=4, sub_layers=layers,
                      sub_layer_ptl=[(rng.random() < 0.5, rng.random() < 0.5) for _ in range(layers - 1)],
                      sub_layer_ordering_present=rng.random() < 0.5, temporal_id_nesting=rng.random() < 0.5,
                      max_dec_pic_buffering_minus1=3, max_num_reorder=1, max_latency_increase_plus1=3,
                      sub_layer_info=info)
    pps = default_pps(init_qp=32)
    pics = plan_pictures(rng, sps, 6, inter=True, sub_layers=layers)
    return [sequence(sps, [pps], pics, default_draw(), access_unit_delimiters=True)]


def pps_replace(rng):
    sps = default_sps(width=96, height=80, log2_ctb=5, pcm=NS(
        bit_depth_luma=8, bit_depth_chroma=8, log2_min=3, log2_max=4, loop_filter_disabled=True))
    first = default_pps(init_qp=30, sign_hiding=True, wpp=True, num_extra_bits=2, deblocking_control=True,
                        deblocking_disabled=True)
    second = clone(first, init_qp=36, sign_hiding=False, wpp=False, num_extra_bits=0, cu_qp_delta=True,
                   diff_cu_qp_delta_depth=1, transquant_bypass=True, transform_skip=True,
                   deblocking_control=False, deblocking_disabled=False, cabac_init_present=True,
                   output_flag_present=True)
    pics = plan_pictures(rng, sps, 5, inter=True)
    for pic in pics[1:]:
        pic.pps_update = second if pic.index % 2 else first
    draw = default_draw(p_bypass=0.2, p_pcm=0.05)
    return [sequence(sps, [first], pics, draw, p_cut=0.05)]


def ctb64_edges(rng):
    sps = default_sps(width=200, height=120, log2_ctb=6, log2_min_cb=3, max_th_depth_intra=2,
                      max_th_depth_inter=2, amp=True)
    pps = default_pps(init_qp=32, sign_hiding=True)
    pics = plan_pictures(rng, sps, 3, inter=True)
    draw = default_draw(p_split=[0.3, 0.4, 0.4, 0.3], density=0.15)
    return [sequence(sps, [pps], pics, draw)]


def bitdepth_mixed(rng):
    sps = default_sps(width=64, height=64, log2_ctb=5, bit_depth_luma=8, bit_depth_chroma=10)
    pps = default_pps(init_qp=30, transform_skip=True)
    pics = plan_pictures(rng, sps, 2, inter=True)
    return [sequence(sps, [pps], pics, default_draw())]


def bipred_same(rng):
    sps = default_sps(width=64, height=64, log2_ctb=5, amp=True, temporal_mvp=True)
    pps = default_pps(init_qp=32)
    pics = plan_pictures(rng, sps, 4, inter=True, max_refs=1)
    for pic in pics[1:]:
        pic.slice_type = SLICE_B
        pic.num_ref_l0 = pic.num_ref_l1 = 1
        pic.num_ref_override = False
        pic.mvd_l1_zero = False
        pic.collocated_from_l0 = rng.random() < 0.5
        pic.collocated_ref_idx = 0
    # mvd over its whole range of 7.4.9.9, so mvp + mvd wraps and lands up to 8,192 samples off the picture
    draw = default_draw(p_skip=0.15, p_merge=0.3, p_intra_in_p=0.05, mvd_max=(1 << 15) - 1, density=0.15)
    return [sequence(sps, [pps], pics, draw)]


def wide_4096(rng):
    sps = default_sps(width=4096, height=48, log2_ctb=4, log2_min_cb=3, log2_max_tb=4, max_th_depth_intra=1,
                      max_th_depth_inter=1, level_idc=120)
    pps = default_pps(init_qp=36)
    pics = plan_pictures(rng, sps, 2, inter=True)
    draw = default_draw(p_split=[0.3, 0.3], density=0.05, p_cbf_luma=0.3, p_cbf_chroma=0.2, p_skip=0.5)
    return [sequence(sps, [pps], pics, draw, no_chroma_sao=True)]


def tile_motion(rng, across=True):
    # SAO off and few residuals, so most inter edges between tiles are decided by motion alone (bS 1)
    sps = default_sps(width=768, height=64, log2_ctb=5, level_idc=120, sao=False)
    pps = default_pps(init_qp=32, tiles=tiles(3, 1, across=across), num_ref_l0_default=2)
    pics = plan_pictures(rng, sps, 4, inter=True, max_refs=2)
    draw = default_draw(p_split=[0.4, 0.3, 0.2], p_intra_in_p=0.0, p_skip=0.2, p_merge=0.2, p_root_cbf=0.15,
                        p_cbf_luma=0.3, density=0.1, mvd_max=64)
    return [sequence(sps, [pps], pics, draw)]


def tile_motion_apart(rng):
    return tile_motion(rng, across=False)


def ctu_bits(rng):
    # levels near the 16-bit limit in every coefficient make a 16x16 CTB take about twice the 5,120 bits that
    # A.4.2 allows it, so the stream breaks that limit on purpose and is not a clean clip
    sps = default_sps(width=48, height=32, log2_ctb=4, log2_min_cb=4, log2_max_tb=4, max_th_depth_intra=0,
                      sao=False)
    pps = default_pps(init_qp=30)
    pics = plan_pictures(rng, sps, 2)
    return [sequence(sps, [pps], pics, default_draw(p_split=[0.0], p_nxn=0.0, p_tskip=0.0, p_cbf_luma=1.0,
                                                    p_cbf_chroma=1.0, density=1.0, last_power=0.01,
                                                    max_level=30000, p_large=1.0))]


def sps_resent(rng):
    # libde265 drops the PPSs of an SPS that arrives again, even unchanged, so the PPS follows it
    sps = default_sps(width=96, height=64, log2_ctb=5, amp=True, vui=random_vui(rng))
    pps = default_pps(init_qp=30, sign_hiding=True)
    pics = plan_pictures(rng, sps, 4, inter=True)
    for pic in pics[1:]:
        pic.sps_update = sps
        pic.pps_update = pps
    return [sequence(sps, [pps], pics, default_draw(), p_cut=0.1, lf_across_all=True)]


def pps_resent(rng):
    # the PPS changes between pictures and is sent again unchanged between the segments of each picture
    sps = default_sps(width=96, height=64, log2_ctb=5)
    first = default_pps(init_qp=30, sign_hiding=True, num_extra_bits=1, deblocking_control=True,
                        beta_offset_div2=rng.randint(-6, 6), tc_offset_div2=rng.randint(-6, 6))
    second = clone(first, init_qp=34, sign_hiding=False, num_extra_bits=0, cu_qp_delta=True,
                   diff_cu_qp_delta_depth=1, cb_qp_offset=rng.randint(-6, 6), cr_qp_offset=rng.randint(-6, 6),
                   deblocking_control=False, beta_offset_div2=0, tc_offset_div2=0)
    pics = plan_pictures(rng, sps, 4, inter=True)
    for pic in pics:
        contents = second if pic.index % 2 else first
        if pic.index:
            pic.pps_update = contents
        pic.mid_pps = contents
    return [sequence(sps, [first], pics, default_draw(), segment_starts=(0, 2, 5), lf_across_all=True)]


def poc_wrap(rng):
    # MaxPicOrderCntLsb 16, so slice_pic_order_cnt_lsb wraps twice in one sequence. Chroma SAO is off because
    # ffmpeg takes some chroma neighbours before their deblocking with 16x16 CTBs
    sps = default_sps(width=64, height=48, log2_ctb=4, log2_max_tb=4, log2_max_poc_lsb=4, temporal_mvp=True)
    pps = default_pps(init_qp=34, num_ref_l0_default=2)
    pics = plan_pictures(rng, sps, 40, inter=True, max_refs=3)
    return [sequence(sps, [pps], pics, default_draw(p_skip=0.4, density=0.15), no_chroma_sao=True)]


def poc_prev_tid0(rng):
    # Groups of six POCs with MaxPicOrderCntLsb 16. Each group starts with a picture that becomes prevTid0Pic
    # (TRAIL_R, or a CRA picture after the first picture), followed in decoding order by two pictures of lower POC
    # that must not become prevTid0Pic. The lower of the two comes last and lies 11 below the next group's first
    # picture, whose POC would come out 16 too low if it were taken.
    sps = default_sps(width=64, height=48, log2_ctb=4, log2_max_tb=4, log2_max_poc_lsb=4, temporal_mvp=True,
                      sub_layers=2, sub_layer_ptl=[(False, False)], temporal_id_nesting=False,
                      max_dec_pic_buffering_minus1=5, max_num_reorder=2)
    pps = default_pps(init_qp=34, num_ref_l0_default=2, num_ref_l1_default=2)
    max_lsb = 1 << sps.log2_max_poc_lsb
    step = 6

    # types of the first follower, type of the last one, TemporalId of both
    followers = {"upper": ((NAL_TRAIL_N, NAL_TRAIL_R, NAL_TSA_N, NAL_STSA_N), NAL_TRAIL_R, 1),
                 "non_ref": ((NAL_TRAIL_N,), NAL_TRAIL_N, 0),
                 "rasl": ((NAL_RASL_N, NAL_RASL_R), NAL_RASL_R, 0),
                 "radl": ((NAL_RADL_N, NAL_RADL_R), NAL_RADL_R, 0)}
    kinds = ("upper", "non_ref", "rasl", "radl") * 2
    entries = [(0, NAL_IDR_W_RADL, 0, [])]
    last = []
    for k, kind in enumerate(kinds, 1):
        head = step * k
        before = head - step
        leading = kind in ("rasl", "radl")
        entries.append((head, NAL_CRA if leading else NAL_TRAIL_R, 0, [] if leading else [before]))
        types, last_type, temporal_id = followers[kind]
        referable = [head] if kind == "radl" else [before, head]
        for poc, nal_type in ((before + rng.randint(2, step - 1), rng.choice(types)), (before + 1, last_type)):
            refs = rng.sample(referable, rng.randint(1, len(referable)))
            entries.append((poc, nal_type, temporal_id, refs))
            if nal_type in (NAL_RASL_R, NAL_RADL_R):
                referable = referable + [poc]
        last.append(len(entries) - 1)
    entries.append((step * (len(kinds) + 1), NAL_TRAIL_R, 0, [step * len(kinds)]))
    pics = plan_coded_order(rng, sps, entries)

    for index in last:
        following = pics[index + 1]
        if derive_poc(following.poc & (max_lsb - 1), pics[index].poc, max_lsb) == following.poc:
            raise ValueError("picture %d placed where it leaves the next POC unchanged" % pics[index].poc)
    return [sequence(sps, [pps], pics, default_draw(p_skip=0.4, density=0.15), no_chroma_sao=True)]


def sps_change(rng):
    # the SPS changes at a P picture, which the standard forbids; the change holds the picture size, and the
    # next IDR picture activates the new contents
    sps = default_sps(width=96, height=64, log2_ctb=5, amp=False, strong_intra=True)
    changed = clone(sps, amp=True, strong_intra=False, max_th_depth_inter=2)
    pps = default_pps(init_qp=30)
    pics = plan_pictures(rng, sps, 6, inter=True, idr_at=(4,))
    pics[2].sps_update = changed
    return [sequence(sps, [pps], pics, default_draw())]


def sps_change_vui(rng):
    # as sps_change, with the VUI as the only difference, which the standard forbids as well
    sps = default_sps(width=96, height=64, log2_ctb=5, vui=random_vui(rng))
    changed = clone(sps, vui=clone(sps.vui, timing=(1, 1000 + rng.randint(1, 999), None), overscan=True))
    pps = default_pps(init_qp=30)
    pics = plan_pictures(rng, sps, 6, inter=True, idr_at=(4,))
    pics[2].sps_update = changed
    return [sequence(sps, [pps], pics, default_draw())]


def pps_change(rng):
    # a PPS with the active PPS id and other contents between the two slices of a picture, which the standard
    # forbids; the contents differ only in chroma QP and deblocking offsets, which the parsing does not use,
    # and the next picture is preceded by the first contents again
    sps = default_sps(width=96, height=64, log2_ctb=5)
    first = default_pps(init_qp=30, deblocking_control=True, beta_offset_div2=-2, tc_offset_div2=1)
    changed = clone(first, cb_qp_offset=6, cr_qp_offset=-6, beta_offset_div2=4, tc_offset_div2=-3)
    pics = plan_pictures(rng, sps, 4, inter=True)
    pics[1].mid_pps = changed
    pics[2].pps_update = first
    return [sequence(sps, [first], pics, default_draw(), segment_starts=(0, 3), lf_across_all=True)]


# streams that break one constraint of the standard on purpose, each for the directed test of its check; they
# are no clean clips. A broken SPS follows a legal sequence, so the stream has pictures of a known size
def _legal_first(rng, width=64, height=64, level_idc=93):
    sps = default_sps(width=width, height=height, log2_ctb=5, level_idc=level_idc)
    return sequence(sps, [default_pps(init_qp=30)], plan_pictures(rng, sps, 2, inter=True), default_draw())


def level_size(rng):
    # 256 x 160 is more than the 36,864 samples of level 1, though each side is within its 543; the legal first
    # sequence has the same size at level 2, so the job's buffers hold the broken one
    sps = default_sps(sps_id=1, width=256, height=160, log2_ctb=5, level_idc=30, max_dec_pic_buffering_minus1=2)
    pps = default_pps(pps_id=1, sps_id=1, init_qp=34)
    pics = plan_pictures(rng, sps, 2, inter=True, pps_ids=(1,))
    return [_legal_first(rng, 256, 160, 60),
            sequence(sps, [pps], pics, default_draw(density=0.1), breaks_limits=True)]


def pcm_min(rng):
    # PCM blocks from 8x8 in a sequence whose smallest coding block is 16x16
    sps = default_sps(sps_id=1, width=64, height=64, log2_ctb=5, log2_min_cb=4, log2_min_tb=2, pcm=NS(
        bit_depth_luma=8, bit_depth_chroma=8, log2_min=3, log2_max=4, loop_filter_disabled=False))
    pps = default_pps(pps_id=1, sps_id=1, init_qp=30)
    return [_legal_first(rng), sequence(sps, [pps], plan_pictures(rng, sps, 2, pps_ids=(1,)), default_draw(), breaks_limits=True)]


def rps_size(rng):
    # an SPS reference picture set of three pictures with sps_max_dec_pic_buffering_minus1 equal to 2
    sps = default_sps(sps_id=1, width=64, height=64, log2_ctb=5, max_dec_pic_buffering_minus1=2,
                      st_rps=[[(-1, True), (-2, True), (-3, True)], [(-1, True)]])
    pps = default_pps(pps_id=1, sps_id=1, init_qp=30)
    return [_legal_first(rng), sequence(sps, [pps], plan_pictures(rng, sps, 2, inter=True, max_refs=1, pps_ids=(1,)), default_draw(),
                     breaks_limits=True)]


def lt_sum(rng):
    # long-term pictures on top of a short-term set that already fills sps_max_dec_pic_buffering_minus1
    sps = default_sps(width=96, height=64, log2_ctb=5, temporal_mvp=True, long_term_present=True,
                      lt_sps=[(0, True), (0, False), (7, True)], log2_max_poc_lsb=4,
                      st_rps=[[(-1, True)]], max_dec_pic_buffering_minus1=2)
    pps = default_pps(init_qp=30, lists_modification=True, num_ref_l0_default=2)
    pics = plan_pictures(rng, sps, 7, inter=True, max_refs=2, long_term=True, list_mod=True)
    return [sequence(sps, [pps], pics, default_draw(), breaks_limits=True)]


def pps_range(rng):
    # two PPSs with a range extension: PPS 0 scales the SAO offsets of luma, a range extension tool outside Main,
    # and PPS 1, which the pictures use, holds only the default values
    sps = default_sps(width=64, height=64, log2_ctb=5)
    refused = default_pps(init_qp=30, range_extension=NS(
        log2_max_transform_skip_block_size_minus2=0, cross_component_prediction=False, log2_sao_offset_scale_luma=1,
        log2_sao_offset_scale_chroma=0))
    plain = default_pps(pps_id=1, init_qp=30, transform_skip=True, range_extension=NS(
        log2_max_transform_skip_block_size_minus2=0, cross_component_prediction=False, log2_sao_offset_scale_luma=0,
        log2_sao_offset_scale_chroma=0))
    pics = plan_pictures(rng, sps, 2, inter=True, pps_ids=(1,))
    return [sequence(sps, [refused, plain], pics, default_draw(), breaks_limits=True)]


# streams for the header positions of records: parameter sets cut short inside an element that follows other
# fixed-length elements, each with an id that no picture uses, after a legal sequence. A set is cut at a byte
# boundary, so the first variant whose element straddles one (or starts at one) is taken
def _cut(variants, write, name, length):
    for variant in variants:
        rbsp = cut_rbsp(lambda bw: write(variant, bw), name, length)
        if rbsp is not None:
            return rbsp
    raise ValueError("no variant cuts %s" % name)


def _hrd(sub_pic):
    return NS(nal=True, vcl=False, sub_pic=sub_pic, tick_divisor_minus2=77, du_delay_length_minus1=19,
              sub_pic_in_sei=True, du_output_delay_length_minus1=22, bit_rate_scale=5, cpb_size_scale=9,
              cpb_size_du_scale=3, delay_lengths_minus1=[23, 17, 29], fixed_general=True, fixed_within_cvs=True,
              elemental_duration_minus1=0, low_delay=False, cpbs=[(1000, 2000, 300, 400, False)])


def _vui(colour=None, timing=None, hrd=None):
    return NS(aspect_ratio=(1, 0, 0), overscan=None, signal=(5, False, colour) if colour else None, chroma_loc=None,
              neutral_chroma=False, display_window=None, timing=timing, hrd=hrd, restriction=False,
              restricted_lists=False)


def cut_vps(rng):
    base = _legal_first(rng)
    sps = base.sps
    cuts = [
        _cut([clone(sps, vps_id=1)], vps_rbsp, "vps_max_layers_minus1", 6),
        _cut([clone(sps, vps_id=2)], vps_rbsp, "vps_reserved_0xffff_16bits", 16),
        _cut([clone(sps, vps_id=3)], vps_rbsp, "general_profile_compatibility_flag[8]", 1),
        _cut([clone(sps, vps_id=4, vps_timing=NS(units=1001, scale=60000, ticks_minus1=ticks, hrd=_hrd(False)))
              for ticks in range(64)], vps_rbsp, "dpb_output_delay_length_minus1", 5),
    ]
    base.options["extra_sets"] = [(NAL_VPS, rbsp) for rbsp in cuts]
    return [base]


def cut_sps(rng):
    base = _legal_first(rng)
    sps = base.sps
    pcm = NS(bit_depth_luma=8, bit_depth_chroma=8, log2_min=3, log2_max=4, loop_filter_disabled=False)

    def variants(**fields):
        return [clone(sps, sps_id=i, max_latency_increase_plus1=latency, **fields)
                for latency in range(8) for i in range(1, 16)]
    cuts = [
        _cut(variants(pcm=pcm), sps_rbsp, "pcm_sample_bit_depth_chroma_minus1", 4),
        _cut(variants(vui=_vui(colour=(1, 1, 1))), sps_rbsp, "transfer_characteristics", 8),
        _cut(variants(vui=_vui(timing=(1001, 60000, None))), sps_rbsp, "vui_time_scale", 32),
        _cut(variants(vui=_vui(timing=(1001, 60000, None), hrd=_hrd(False))), sps_rbsp,
             "au_cpb_removal_delay_length_minus1", 5),
        _cut(variants(vui=_vui(timing=(1001, 60000, 0), hrd=_hrd(True))), sps_rbsp,
             "du_cpb_removal_delay_increment_length_minus1", 5),
    ]
    base.options["extra_sets"] = [(NAL_SPS, rbsp) for rbsp in cuts]
    return [base]


def cut_pps(rng):
    base = _legal_first(rng)

    def variants(**fields):
        # the count of Exp-Golomb elements, each of an odd length, sets the parity of a position
        return [default_pps(pps_id=i, init_qp=qp, cu_qp_delta=delta, **fields)
                for delta in (False, True) for qp in range(22, 38) for i in range(1, 64)]
    cuts = [
        _cut(variants(num_extra_bits=2), pps_rbsp, "num_extra_slice_header_bits", 3),
        _cut(variants(transform_skip=True), pps_rbsp, "cu_qp_delta_enabled_flag", 1),
        _cut(variants(weighted_pred=True), pps_rbsp, "transquant_bypass_enabled_flag", 1),
        _cut(variants(sign_hiding=True), pps_rbsp, "cabac_init_present_flag", 1),
        _cut(variants(transquant_bypass=True), pps_rbsp, "tiles_enabled_flag", 1),
        _cut(variants(transquant_bypass=True), pps_rbsp, "entropy_coding_sync_enabled_flag", 1),
        _cut(variants(), pps_rbsp, "deblocking_filter_control_present_flag", 1),
        _cut(variants(deblocking_control=True, deblocking_override_enabled=True), pps_rbsp,
             "pps_deblocking_filter_disabled_flag", 1),
    ]
    base.options["extra_sets"] = [(NAL_PPS, rbsp) for rbsp in cuts]
    return [base]


def pair_range(rng):
    # the second element of a pair out of range, one SPS each: PcmBitDepthC above BitDepthC with PcmBitDepthY
    # legal, Log2MaxIpcmCbSizeY above CtbLog2SizeY, 8x8 CTBs, MinTbLog2SizeY equal to MinCbLog2SizeY, a width that
    # is no multiple of MinCbSizeY, and MaxTbLog2SizeY above CtbLog2SizeY
    base = _legal_first(rng)
    sps = base.sps
    broken = [
        clone(sps, sps_id=1, pcm=NS(bit_depth_luma=8, bit_depth_chroma=10, log2_min=3, log2_max=4,
                                    loop_filter_disabled=False)),
        clone(sps, sps_id=2, log2_ctb=4, log2_max_tb=4, pcm=NS(bit_depth_luma=8, bit_depth_chroma=8, log2_min=4,
                                                               log2_max=5, loop_filter_disabled=False)),
        clone(sps, sps_id=3, log2_min_cb=3, log2_ctb=3, log2_max_tb=3),
        clone(sps, sps_id=4, log2_min_cb=3, log2_min_tb=3),
        clone(sps, sps_id=5, width=56, log2_min_cb=4),
        clone(sps, sps_id=6, log2_ctb=4, log2_max_tb=5),
    ]
    base.options["extra_sets"] = [(NAL_SPS, sps_rbsp(broken_sps)) for broken_sps in broken]
    return [base]


# streams for the POC of records, the range of delta_poc_msb_cycle_lt and the DPB after damage, from fixed
# picture plans
def _planned(specs, pps_id=0):
    """Pictures from (POC, nal_unit_type, slice_type, RPS) each, the RPS as (delta, used) pairs, negative deltas
    first from the nearest."""
    pictures = []
    for n, (poc, nal_type, slice_type, rps) in enumerate(specs):
        pictures.append(NS(index=n, poc=poc, nal_type=nal_type, slice_type=slice_type, rps=list(rps), rps_sps_idx=None,
                           rps_predict=None, lt=[], temporal_mvp=False, num_ref_l0=1, num_ref_l1=1,
                           num_ref_override=False, list_entries=None, list_entries_l1=None, mvd_l1_zero=False,
                           collocated_from_l0=True, collocated_ref_idx=0, max_merge_cand=5,
                           num_pic_total_curr=sum(1 for _, used in rps if used), output_flag=True,
                           no_output_of_prior_pics=False, pps_id=pps_id, temporal_id=0))
    return pictures


def _pcm_sps(**fields):
    # 16x16 CTBs that are each one PCM CU, with SAO and deblocking off, so a picture holds its coded samples
    fields = {"width": 48, "height": 16, **fields}
    return default_sps(log2_ctb=4, log2_min_cb=4, log2_min_tb=2, log2_max_tb=4, max_th_depth_intra=0,
                       max_th_depth_inter=0, sao=False, pcm=NS(
                           bit_depth_luma=8, bit_depth_chroma=8, log2_min=4, log2_max=4, loop_filter_disabled=False),
                       **fields)


def _pcm_pps(**fields):
    return default_pps(init_qp=30, deblocking_control=True, deblocking_disabled=True, **fields)


def _pcm_draw():
    return default_draw(p_pcm=1.0, p_nxn=0.0, p_skip=1.0, p_intra_in_p=0.0)


def msb_cycle_range(rng):
    # delta_poc_msb_cycle_lt at its bound, 2^24 with log2_max_pic_order_cnt_lsb_minus4 4, in POC 2, and one above
    # it in POC 4, which is concealed whole as POC 3; both entries have poc_lsb_lt 5 and are not used by the
    # picture, and no picture has POC 5
    sps = default_sps(width=64, height=64, log2_ctb=5, long_term_present=True, log2_max_poc_lsb=8)
    pics = _planned([(0, NAL_IDR_W_RADL, SLICE_I, []), (1, NAL_TRAIL_R, SLICE_P, [(-1, True)]),
                     (2, NAL_TRAIL_R, SLICE_P, [(-1, True)]), (4, NAL_TRAIL_R, SLICE_P, [(-2, True)])])
    for pic, cycle in ((pics[2], 1 << 24), (pics[3], (1 << 24) + 1)):
        pic.lt = [NS(lsb=5, used=False, msb_present=True, msb_cycle=cycle, sps_idx=None)]
    return [sequence(sps, [default_pps(init_qp=30)], pics, default_draw(), breaks_limits=True)]


def ref_missing_poc(rng):
    # POC 1 is never sent, and POC 2 names it beside POC 0
    sps = default_sps(width=64, height=64, log2_ctb=5)
    pics = _planned([(0, NAL_IDR_W_RADL, SLICE_I, []), (1, NAL_TRAIL_R, SLICE_P, [(-1, True)]),
                     (2, NAL_TRAIL_R, SLICE_P, [(-1, True), (-2, True)])])
    return [sequence(sps, [default_pps(init_qp=30)], pics, default_draw(), lost={1: "all"})]


def slice_gap_pcm(rng):
    # three independent one-CTB segments a picture; the middle one of the second picture is not sent
    sps = _pcm_sps()
    pics = _planned([(0, NAL_IDR_W_RADL, SLICE_I, []), (1, NAL_TRAIL_R, SLICE_I, [(-1, True)])])
    return [sequence(sps, [_pcm_pps()], pics, _pcm_draw(), segment_starts=(0, 1, 2), lost={1: {1}})]


def grey_persist(rng):
    # the stream starts at POC 2, whose RPS names POC 1; POC 3 names POC 2 and POC 1, and predicts from POC 1 alone
    sps = default_sps(width=64, height=32, log2_ctb=5)
    pics = _planned([(0, NAL_IDR_W_RADL, SLICE_I, []), (1, NAL_TRAIL_R, SLICE_P, [(-1, True)]),
                     (2, NAL_TRAIL_R, SLICE_P, [(-1, True)]),
                     (3, NAL_TRAIL_R, SLICE_P, [(-1, True), (-2, True)])])
    pics[3].list_entries = [1]
    pps = default_pps(init_qp=30, lists_modification=True)
    return [sequence(sps, [pps], pics, default_draw(p_skip=0.6, p_intra_in_p=0.0), lost={0: "all", 1: "all"})]


def dpb_full(rng):
    # sixteen PCM pictures that keep every earlier one fill the DPB of sps_max_dec_pic_buffering_minus1 15; POC 16
    # keeps POC 0 and 2 to 15 and loses its first segment, and POC 18 keeps the same pictures and copies POC 0
    # with skipped CUs of zero motion
    sps = _pcm_sps(max_dec_pic_buffering_minus1=15)
    specs = [(0, NAL_IDR_W_RADL, SLICE_I, [])]
    for poc in range(1, 16):
        specs.append((poc, NAL_TRAIL_R, SLICE_I, [(-d, False) for d in range(1, poc + 1)]))
    kept = [q for q in range(15, 1, -1)] + [0]
    specs.append((16, NAL_TRAIL_R, SLICE_I, [(q - 16, False) for q in kept]))
    specs.append((18, NAL_TRAIL_R, SLICE_P, [(q - 18, q == 0) for q in kept]))
    return [sequence(sps, [_pcm_pps()], _planned(specs), _pcm_draw(), segment_starts=(0, 2), lost={16: {0}})]


def _irap_curr(nal_type, rps_from_sps=False, long_term=False):
    # IDR, TRAIL_R 4, then an IRAP picture of I slices at POC 8 whose RPS marks POC 4 as used, which 7.4.7.2
    # forbids, and TRAIL_R 12 that copies it. One 16x16 PCM CTB a picture, MaxPicOrderCntLsb 16
    sps = _pcm_sps(width=16, log2_max_poc_lsb=4, long_term_present=long_term,
                   st_rps=[[(-4, True)]] if rps_from_sps else [])
    pics = _planned([(0, NAL_IDR_W_RADL, SLICE_I, []), (4, NAL_TRAIL_R, SLICE_P, [(-4, True)]),
                     (8, nal_type, SLICE_I, [] if long_term else [(-4, True)]),
                     (12, NAL_TRAIL_R, SLICE_P, [(-4, True)])])
    irap = pics[2]
    if rps_from_sps:
        irap.rps_sps_idx = 0
    if long_term:
        irap.lt = [NS(lsb=4, used=True, msb_present=False, msb_cycle=0, sps_idx=None)]
        irap.num_pic_total_curr = 1
    return [sequence(sps, [_pcm_pps()], pics, _pcm_draw())]


def cra_curr(rng):
    return _irap_curr(NAL_CRA)


def cra_curr_sps(rng):
    return _irap_curr(NAL_CRA, rps_from_sps=True)


def cra_curr_lt(rng):
    return _irap_curr(NAL_CRA, long_term=True)


def bla_curr(rng):
    return _irap_curr(NAL_BLA_W_LP)


def _broken(base, rule):
    """The profile base with one slice-data rule broken once, at the first chance the stream gives."""
    def profile(rng):
        seqs = base(rng)
        for seq in seqs:
            seq.draw.break_rule = rule
        return seqs
    profile.__name__ = rule
    return profile


def _qp_delta_base(rng):
    sps = default_sps(width=64, height=64, log2_ctb=5)
    pps = default_pps(init_qp=30, cu_qp_delta=True, diff_cu_qp_delta_depth=1)
    return [sequence(sps, [pps], plan_pictures(rng, sps, 2, inter=True), default_draw())]


def _mvd_base(rng):
    sps = default_sps(width=64, height=64, log2_ctb=5)
    pps = default_pps(init_qp=30)
    pics = plan_pictures(rng, sps, 3, inter=True, max_refs=1)
    return [sequence(sps, [pps], pics, default_draw(p_skip=0.0, p_merge=0.0, p_intra_in_p=0.0))]


def _intra_base(rng):
    sps = default_sps(width=64, height=64, log2_ctb=5)
    pps = default_pps(init_qp=30)
    return [sequence(sps, [pps], plan_pictures(rng, sps, 2), default_draw())]


def _wpp_base(rng):
    sps = default_sps(width=96, height=64, log2_ctb=5)
    pps = default_pps(init_qp=30, wpp=True)
    return [sequence(sps, [pps], plan_pictures(rng, sps, 2), default_draw())]


cu_qp_delta_range = _broken(_qp_delta_base, "cu_qp_delta_range")
mvd = _broken(_mvd_base, "mvd")
level_prefix = _broken(_intra_base, "level_prefix")
level_range = _broken(_intra_base, "level_range")
last_ctu = _broken(_intra_base, "last_ctu")
entry_point = _broken(_wpp_base, "entry_point")
end_of_subset = _broken(_wpp_base, "end_of_subset")


def _variant(base, **options):
    """The profile base with extra slice options; the draw differs, since the seed takes the variant's name."""
    def profile(rng):
        seqs = base(rng)
        for seq in seqs:
            seq.options.update(options)
        return seqs
    return profile


# variants that keep clear of the ffmpeg departures from 8.7.3: every slice filters across slices, or no
# slice applies chroma SAO (with 16x16 CTBs ffmpeg also reads some chroma neighbours before their deblocking)
ctb16_across = _variant(ctb16, lf_across_all=True, no_chroma_sao=True)
output_flags_across = _variant(output_flags, lf_across_all=True)
slices_dependent_across = _variant(slices_dependent, lf_across_all=True)
pcm_bypass_luma_sao = _variant(pcm_bypass, no_chroma_sao=True)
wpp_luma_sao = _variant(wpp, no_chroma_sao=True)
pps_replace_luma_sao = _variant(pps_replace, no_chroma_sao=True)
for _name in ("ctb16_across", "output_flags_across", "slices_dependent_across", "pcm_bypass_luma_sao",
              "wpp_luma_sao", "pps_replace_luma_sao"):
    globals()[_name].__name__ = _name


PROFILES = {f.__name__: f for f in (
    intra_basic, intra_main10, ctb16, ctb32, minmax_tu, tiles_uniform, tiles_explicit, wpp, wpp_narrow,
    slices_dependent, pcm_bypass, qp_delta, deblock_sao, output_flags, conf_window, inter_basic, inter_ltr,
    inter_b, weighted, scaling_lists, sub_layers, pps_replace, ctb64_edges, bitdepth_mixed, bipred_same,
    wide_4096, tile_motion, tile_motion_apart, ctb16_across, output_flags_across, slices_dependent_across,
    pcm_bypass_luma_sao, wpp_luma_sao, pps_replace_luma_sao, ctu_bits, sps_resent, pps_resent, poc_wrap,
    poc_prev_tid0, sps_change, sps_change_vui, pps_change, level_size, pcm_min, rps_size, lt_sum, pps_range,
    cu_qp_delta_range, mvd, level_prefix, level_range,
    last_ctu, entry_point, end_of_subset, cut_vps, cut_sps, cut_pps, pair_range, msb_cycle_range, ref_missing_poc,
    slice_gap_pcm, grey_persist, dpb_full, cra_curr, cra_curr_sps, cra_curr_lt, bla_curr)}

# profiles whose streams ffmpeg refuses by design; they are checked against the reference model alone
with open(os.path.join(os.path.dirname(os.path.abspath(__file__)), "model_only")) as _f:
    MODEL_ONLY = set(_f.read().split())


# intra pictures coded wholly as PCM without loop filtering, for the recovery tests: each CTU's samples are known
# exactly, so a decoded CTU can be told from a concealed one
def _pcm_picture(rng, width, height, starts):
    sps = default_sps(width=width, height=height, log2_ctb=4, log2_min_cb=3, log2_max_tb=4, sao=False, pcm=NS(
        bit_depth_luma=8, bit_depth_chroma=8, log2_min=3, log2_max=4, loop_filter_disabled=True))
    pps = default_pps(init_qp=30)
    draw = default_draw(p_pcm=1.0, p_nxn=0.0)
    return [sequence(sps, [pps], plan_pictures(rng, sps, 1), draw, segment_starts=starts)]


def pcm_idr(rng):
    return _pcm_picture(rng, 32, 16, (0,))


def pcm_segments(rng):
    return _pcm_picture(rng, 48, 32, (0, 3))


PROFILES.update({f.__name__: f for f in (pcm_idr, pcm_segments)})
