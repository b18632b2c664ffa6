"""Stream profiles. Each one draws a family of features on top of plain defaults."""

import os
from types import SimpleNamespace as NS

from params import SLICE_B
from stream import (clone, default_draw, default_pps, default_sps, draw_weights, plan_b_pictures,
                    plan_pictures, random_scaling_lists, random_vui, tiles)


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
    pcm_bypass_luma_sao, wpp_luma_sao, pps_replace_luma_sao, ctu_bits, sps_resent, pps_resent, sps_change,
    sps_change_vui, pps_change, level_size, pcm_min, rps_size, lt_sum, pps_range, cu_qp_delta_range, mvd, level_prefix, level_range,
    last_ctu, entry_point, end_of_subset)}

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
