Bitstream writer
================

The bitstream writer in dv/writer draws random legal HEVC Main and Main 10 streams (4:2:0, 8 and 10 bits) on
fixed seeds. It covers the syntax that ffmpeg's encoder never emits, such as tiles, PCM, dependent slices and
long-term references. It is plain Python 3 with the standard library only and has its own CABAC encoder, written
from clause 9.3 of ITU-T H.265. The writer does not reconstruct pictures. Expected pictures come from ffmpeg, as
for every other clip.

.. code-block:: text

    dv/writer/hevc_writer.py --seed N --profile NAME --out FILE.hevc [--pcm-trace FILE] [--jobs FILE]
    dv/writer/make_streams.sh [work directory]

The first command writes one stream and prints a line of counts (pictures, slices, slice segments, substreams,
emulation-prevention bytes inside substreams, CTUs, CUs, PCM CUs, bypass CUs, skipped CUs, transform units and
cu_qp_delta values). With ``--jobs`` it also writes the byte range of every access unit, one a line in the
format that the top-level testbench and the model read as the host's jobs. The second makes the committed set
dv/tests/cases/writer_*.hevc and checks each stream as described under Checks. A stream depends only on its profile and seed, because the random generator is seeded
with both. The committed streams were made with Python 3.11.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Contents
   * - bits.py
     - bit writer, ue(v) and se(v), NAL unit headers, emulation prevention (7.4.2) and Annex B start codes
   * - params.py
     - VPS, SPS, PPS and slice segment header writers (7.3.2, 7.3.6), short-term RPS with inter-RPS
       prediction (7.3.7, equations 7-61 and 7-62), scaling_list_data and pred_weight_table
   * - cabac.py
     - context initialization tables and process (9.3.2.2), the arithmetic encoder of 9.3.4.3 with
       renormalization, bypass, terminate and flush, and the bypass binarizations of 9.3.3
   * - picture.py
     - tile and CTB scans (6.5.1), and the random coding tree, SAO, CU, PU, TU and residual syntax of 7.3.8
       with the context selection of 9.3.4.2
   * - stream.py
     - parameter-set defaults, picture plans with their reference picture sets, slice segment plans, and stream
       assembly with entry points
   * - profiles.py
     - the profiles, each a set of parameter sets, a picture plan and drawing probabilities
   * - compare_yuv.py
     - frame-by-frame comparison of two raw decodes, used by make_streams.sh
   * - check_pcm.py
     - comparison of the PCM CUs of a writer trace (``--pcm-trace FILE``) with a raw decode
   * - drop_inner_params.py
     - a copy of a stream without the parameter sets that lie between two slice segments of one picture
   * - model_only
     - the profiles whose streams ffmpeg refuses by design, one per line
   * - with_records
     - the profiles whose streams break a rule on purpose that ffmpeg passes, one per line. The model's clip
       check expects error records on them, and the damage campaign takes none of them as a source

Syntax drawn
------------

Parameter sets carry every field that the parameter-set specification of the decoder stores: conformance
windows, bit depths 8 and 10 (luma and chroma may differ), CTB sizes 16, 32 and 64, minimum CB sizes 8 and 16,
transform sizes 4 to 32 with hierarchy depths 0 to the largest legal one, AMP, SAO, PCM with its bit depths,
sizes and loop-filter flag, short-term RPS sets in the SPS (explicit and predicted), long-term candidates in the
SPS, temporal MVP, strong intra smoothing, scaling lists in the SPS and the PPS (coded, copied from another
matrix and default), sign hiding, CABAC init flag, constrained intra prediction, transform skip, cu_qp_delta
with every diff_cu_qp_delta_depth, chroma QP offsets in the PPS and the slice header, weighted prediction flags,
transquant bypass, tiles with uniform and explicit spacing and either setting of
loop_filter_across_tiles_enabled_flag, WPP, deblocking control with override, lists modification, the parallel
merge level, extra slice header bits and the slice header extension. The SPS of two profiles carries VUI with
HRD parameters (NAL and VCL, with and without sub-picture parameters). Fields of the VUI that would constrain
the rest of the draw keep their permissive values (motion_vectors_over_pic_boundaries_flag 1, no display window,
no field coding). One profile has three temporal sub-layers, with sub-layer profile and level flags, ordering
information per sub-layer or for the highest only, and TRAIL_N, TSA_N and STSA_N pictures in the upper sub-
layers. Access unit delimiters appear in two profiles and an end-of-sequence NAL unit in one. SEI and the range
extensions are never drawn.

Slice headers draw the slice type (I, P and B), pic_output_flag, no_output_of_prior_pics_flag on IDR pictures,
explicit, SPS and predicted short-term RPS, long-term entries from the SPS list and coded ones with and without
delta_poc_msb_present_flag, the active reference counts with and without override, list modification of both
lists, mvd_l1_zero_flag, the collocated picture, explicit weight tables over their whole legal range, the
merge candidate count, the slice QP (including the extremes of its range), SAO and deblocking flags and offsets,
and the loop filter across slices.

A profile can also give its pictures in decoding order as a list of POC, nal_unit_type, TemporalId and the POCs
that the picture references (``plan_coded_order`` in stream.py). Each RPS then holds the pictures that the
current or a later picture references, used by the current picture where it references them. This gives CRA
pictures after the first picture with RASL and RADL pictures, TRAIL_N pictures of TemporalId 0 and pictures
decoded after one of higher POC. The list can also hold BLA pictures (nal_unit_type 16 to 18) without
references. A BLA picture's POC is its slice_pic_order_cnt_lsb, because PicOrderCntMsb is 0, and it empties the
DPB, so no later picture may reference a picture decoded before it.

A profile can instead give every picture's POC, nal_unit_type, slice type and RPS directly (``_planned`` in
profiles.py), with long-term entries and an SPS set chosen per picture. This is how the directed streams below
place an RPS that a decoder must find wrong.

Slice data draws SAO parameters with merges, split flags, intra modes through the MPM list, every intra and
inter partition, PCM with aligned raw samples, transquant bypass, merge and AMVP with mvd, ref_idx and
inter_pred_idc, transform trees, cu_qp_delta, transform skip and residuals. Residual levels run from 1 to the
profile's largest level, so the Rice parameter adapts through all its values, and the sign of a hidden
coefficient is left out as 7.3.8.11 requires. PCM samples are all zero in a share of the PCM CUs, because zero
runs force emulation-prevention bytes into the slice data.

Legality
~~~~~~~~

The writer keeps every stream inside the constraints of the standard that a random draw can break:

* A tile column is at least 256 luma samples wide and a tile row at least 64 high (A.3.2 and A.3.3, Main and
  Main 10 profiles).
* A slice or slice segment that starts inside a tile ends in that tile, and one that covers several tiles
  covers them whole (6.3.1). With WPP, a slice or segment that starts inside a CTB row ends in that row.
* Every reference picture set names only pictures still in the DPB, that is, those that the previous set kept
  and the previous reference picture. A picture stays long-term once it is long-term, and a P or B slice has
  at least one picture in NumPicTotalCurr. The DPB size and reorder count in the SPS cover the plan.
* The slice QP stays in -QpBdOffsetY to 51, CuQpDeltaVal in the range of 7.4.9.14, chroma offsets add up to
  -12 to 12, and coefficient levels stay far inside 16 bits.
* The SPS keeps to the level it declares (general_level_idc 93 unless the profile sets it): the picture size
  and sides within MaxLumaPs of Table A.8, sps_max_dec_pic_buffering_minus1 + 1 within MaxDpbSize of A.4.2,
  sps_max_num_reorder_pics within the DPB size, every RPS of the SPS within sps_max_dec_pic_buffering_minus1
  and PCM blocks no smaller than the smallest coding block. ``check_limits`` in ``stream.py`` refuses a
  sequence that breaks them, unless its profile breaks them on purpose.
* Every parameter set ends in a stop bit and zero bits, IRAP pictures, the VPS and the SPS have TemporalId 0,
  and the pictures of upper sub-layers are TRAIL_N, TSA_N or STSA_N pictures that no picture references.
* In a plan given in decoding order, every POC follows from its slice_pic_order_cnt_lsb and prevTid0Pic, and
  the current picture, prevTid0Pic and the pictures of the RPS span less than MaxPicOrderCntLsb / 2 (8.3.1).
  The profile keeps RADL pictures to references of their CRA picture and of RADL pictures, puts leading
  pictures before the trailing pictures of their CRA picture, and lets no trailing picture keep a picture that
  precedes its CRA picture. A BLA picture's POC lies in 0 to MaxPicOrderCntLsb - 1.
* Entry point offsets count the emulation-prevention bytes of their substream (7.4.7.1). Because a substream
  and a slice header always end in a non-zero byte, escaping one substream never depends on another.

Contexts are initialized at the start of each tile and slice segment, synchronized from the second CTB of the
row above at each WPP row start when that CTB is available, and restored from the end of the previous slice
segment for a dependent segment (9.3.1). The encoder flush after end_of_slice_segment_flag,
end_of_subset_one_bit and pcm_flag writes the final 1 that serves as the stop or alignment bit, and zero bits
then reach the byte boundary.

Profiles and streams
--------------------

Each profile exercises one family of features. The committed stream of a profile is
dv/tests/cases/writer_NAME.hevc, made with the seed that make_streams.sh lists.

.. list-table::
   :header-rows: 1
   :widths: 17 5 8 10 60

   * - Profile
     - Seed
     - Size (px)
     - Pictures
     - Features
   * - intra_basic
     - 1
     - 128x64
     - 2 I
     - CTB 64, sign hiding, transform skip, chroma QP offsets, cabac_zero_words after slice data
   * - intra_main10
     - 1
     - 72x40
     - 2 I
     - 10 bits, CTB 32, slice QP at the ends of its range, levels up to 1,500
   * - ctb16
     - 1
     - 72x56
     - 3 I, P
     - CTB 16, AMP, cu_qp_delta at depth 1, several slices
   * - ctb32
     - 1
     - 200x120
     - 3 I, P
     - CTB 32, partial CTBs at the right and bottom edges, AMP, max_transform_hierarchy_depth_inter 0
   * - minmax_tu
     - 1
     - 96x64
     - 4 I, P
     - two sequences: 4x4 to 32x32 transforms at depth 3, then minimum CB 16 with 8x8 transforms only
   * - tiles_uniform
     - 1
     - 544x144
     - 3 I, P
     - 2x2 uniform tiles, loop filter across tiles on in one PPS and off in the other, PCM
   * - tiles_explicit
     - 1
     - 576x192
     - 2 I
     - 2x3 explicit tiles in two layouts, slices inside tiles, dependent slices, PCM
   * - wpp
     - 2
     - 160x96
     - 3 I, P
     - WPP with slices and dependent slices starting anywhere legal, PCM of 7 and 6 bits without loop filter
   * - wpp_narrow
     - 1
     - 32x96
     - 3 I, P
     - WPP in a picture one CTB wide, dependent slices
   * - slices_dependent
     - 1
     - 128x96
     - 3 I, P
     - many slices and dependent slices, I slices in P pictures, CABAC init flag, slice chroma QP offsets,
       deblocking override, extra slice header bits, cabac_zero_words
   * - pcm_bypass
     - 1
     - 96x64
     - 4 I, P
     - two sequences: PCM with the loop filter, then PCM without it, both with transquant bypass, access unit
       delimiters and an end-of-sequence NAL unit between the sequences
   * - qp_delta
     - 1
     - 128x64
     - 4 I
     - 10 bits, cu_qp_delta at depths 0 to 3 of a 64x64 CTB, chroma QP offsets in PPS and slice header
   * - deblock_sao
     - 1
     - 96x64
     - 4 I, P
     - four PPS: no deblocking control, deblocking off, offsets with override, off with override and no
       filtering across slices, SAO on and off per slice
   * - output_flags
     - 1
     - 80x48
     - 6 I, P
     - pic_output_flag 0, a second IDR with no_output_of_prior_pics_flag, reorder 2, conformance window, slice
       header extension, VUI
   * - conf_window
     - 1
     - 104x72
     - 2 I, P
     - conformance window on all four sides, VUI
   * - inter_basic
     - 1
     - 128x64
     - 5 I, P
     - merge, skip, AMVP, up to 3 references, TMVP, SPS and predicted RPS, parallel merge level
   * - inter_ltr
     - 1
     - 96x64
     - 7 I, P
     - long-term reference from the SPS list and coded, with and without MSB, list modification
   * - inter_b
     - 1
     - 96x64
     - 7 I, P, B
     - B pictures out of output order, bi-prediction, mvd_l1_zero_flag, list modification of both lists
   * - weighted
     - 1
     - 64x64
     - 5 I, P, B
     - 10 bits, explicit weighted prediction in P and B slices
   * - scaling_lists
     - 1
     - 96x64
     - 5 I, P
     - scaling lists in the SPS and the PPS, then a sequence with the default lists
   * - sub_layers
     - 1
     - 64x48
     - 6 I, P
     - three temporal sub-layers, access unit delimiters
   * - pps_replace
     - 1
     - 96x80
     - 5 I, P
     - PPS 0 sent again with other contents before every picture (WPP, cu_qp_delta, bypass, extra bits and
       deblocking control change), PCM without loop filter
   * - ctb64_edges
     - 1
     - 200x120
     - 3 I, P
     - CTB 64 with implicit splits of partial CTBs at the right and bottom edges
   * - bitdepth_mixed
     - 1
     - 64x64
     - 2 I, P
     - 8-bit luma with 10-bit chroma (refused by ffmpeg, see below)
   * - bipred_same
     - 1
     - 64x64
     - 4 I, B
     - B pictures whose two lists hold the same single picture, mvd over its whole range, so that the motion
       vectors wrap and point up to 8,192 samples outside the reference
   * - wide_4096
     - 1
     - 4096x48
     - 2 I, P
     - CTB 16 in a picture 256 CTBs wide, level 4, luma SAO only
   * - tile_motion
     - 1
     - 768x64
     - 4 I, P
     - three tile columns with loop filtering across tiles, SAO off, no intra CUs in P pictures and few residuals
   * - tile_motion_apart
     - 1
     - 768x64
     - 4 I, P
     - as tile_motion with loop_filter_across_tiles_enabled_flag 0
   * - ctb16_across, output_flags_across, slices_dependent_across
     - 1
     -
     -
     - the profile of the same name with slice_loop_filter_across_slices_enabled_flag 1 in every slice
       (ctb16_across also without chroma SAO)
   * - pcm_bypass_luma_sao, wpp_luma_sao, pps_replace_luma_sao
     - 1
     -
     -
     - the profile of the same name with slice_sao_chroma_flag 0 in every slice
   * - sps_resent
     - 1
     - 96x64
     - 4 I, P
     - the active SPS, then its PPS, sent again unchanged before every P picture, VUI. libde265 drops its
       reference pictures when an SPS arrives again, so only ffmpeg checks this stream
   * - pps_resent
     - 1
     - 96x64
     - 4 I, P
     - PPS 0 changed between pictures (sign hiding, extra slice header bits, cu_qp_delta, chroma QP and
       deblocking offsets) and sent again unchanged between the three slices of every picture. ffmpeg
       refuses any PPS between two slices of a picture, so the stream is in ``model_only``
   * - poc_wrap
     - 1
     - 64x48
     - 40 I, P
     - CTB 16, log2_max_pic_order_cnt_lsb_minus4 0 in one sequence, so the POC LSBs wrap twice, up to 3
       references, TMVP, no chroma SAO
   * - poc_prev_tid0
     - 1
     - 64x48
     - 26 I, P, B
     - as poc_wrap with POCs up to 54, in groups of six. Each group begins with a TRAIL_R picture or a CRA
       picture, and two pictures of lower POC follow it in decoding order: pictures of TemporalId 1 (two
       sub-layers), TRAIL_N pictures, RASL pictures or RADL pictures, in turn. None of these may become
       prevTid0Pic. The last of each group lies 11 below the next group's first picture, whose POC comes out
       16 too low when that picture is taken as prevTid0Pic
   * - cra_curr
     - 1
     - 16x16
     - 4 I, P
     - one PCM CTB a picture, MaxPicOrderCntLsb 16: an IDR picture, TRAIL_R POC 4, a CRA picture at POC 8 of I
       slices whose RPS, coded in the slice header, marks POC 4 as used by the current picture, and TRAIL_R
       POC 12, which copies POC 8 with skipped CUs. The CRA picture breaks 7.4.7.2 (NumPicTotalCurr equal to 0
       in a BLA or CRA picture) on purpose. Every picture is still decoded, since I slices use no reference
   * - cra_curr_sps
     - 1
     - 16x16
     - 4 I, P
     - as cra_curr, with the CRA picture's set taken from the SPS (short_term_ref_pic_set_sps_flag 1)
   * - cra_curr_lt
     - 1
     - 16x16
     - 4 I, P
     - as cra_curr, with POC 4 as a long-term entry of the CRA picture's slice header (poc_lsb_lt 4,
       used_by_curr_pic_lt_flag 1) beside an empty short-term set
   * - bla_curr
     - 1
     - 16x16
     - 4 I, P
     - as cra_curr, with a BLA_W_LP picture in place of the CRA picture. Its NoRaslOutputFlag is 1, so the
       decoder holds no picture for POC 4
   * - sps_change
     - 1
     - 96x64
     - 6 I, P
     - SPS 0 sent with other contents (AMP, strong intra smoothing, transform depth) before the third
       picture, a P picture, and activated by the IDR picture two pictures later. The standard forbids the
       change, so the stream is not in the committed set. The top-level PARAM_SET test writes it with its
       access units as jobs (``TOP_WRITTEN``)
   * - sps_change_vui
     - 1
     - 96x64
     - 6 I, P
     - as sps_change, with another VUI (timing and overscan) as the only difference, which the standard
       forbids as well
   * - pps_change
     - 1
     - 96x64
     - 4 I, P
     - PPS 0 sent with other chroma QP and deblocking offsets between the two slices of the second picture,
       and with its first contents before the third. The standard forbids the change, so the stream is
       written by the top-level test as sps_change is. The slices stay coded with the first contents
   * - ctu_bits
     - 1
     - 48x32
     - 2 I
     - CTB 16 with every coefficient coded at a level of 15,000 to 30,000, so each CTU takes about 11,500
       bits against the 5,120 that A.4.2 allows. The stream breaks that limit on purpose, so it is not in the
       committed set; the top-level CTU_BITS test writes it (``TOP_WRITTEN`` in ``dv/top/top.mk``)

The profiles below break one constraint of the standard on purpose, each for the directed top-level test of
its check (``TOP_WRITTEN``), so none is in the committed set. The SPS profiles put their broken SPS, with ids 1,
after a legal 64x64 sequence, so the stream has pictures and the broken sequence is concealed.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Profile
     - Broken on purpose
   * - level_size
     - 256x160 at level 1, whose MaxLumaPs is 36,864, after a legal sequence of the same size at level 2, so
       the job's buffers hold it
   * - pcm_min
     - PCM blocks from 8x8 with a smallest coding block of 16x16
   * - rps_size
     - an SPS RPS of three pictures with sps_max_dec_pic_buffering_minus1 2
   * - lt_sum
     - the inter_ltr pictures with sps_max_dec_pic_buffering_minus1 2, so short-term and long-term entries
       together exceed it
   * - pps_range
     - two PPSs with a range extension: PPS 0 with log2_sao_offset_scale_luma 1, a tool outside Main, and PPS
       1, which the pictures use, with the default values only
   * - cu_qp_delta_range, mvd, level_prefix, level_range, last_ctu, entry_point, end_of_subset
     - one slice-data limit, once in the stream at the first chance (``break_rule`` of the draw): CuQpDeltaVal
       one above its range, an MVD of 2^15, a first coded level of 32,773 (a coeff_abs_level_remaining prefix
       of 18 ones) or of 32,768, end_of_slice_segment_flag 0 at the last CTU of the picture, the first entry
       point one byte late, and end_of_subset_one_bit 0

The profiles below serve the directed tests of record positions and of the DPB after damage, also through
``TOP_WRITTEN``. A profile can append parameter sets to those of its sequence, whole or cut short: the bit
writer notes where named elements begin, and a set is cut at the first byte boundary inside the chosen element
(or at its first bit), over a list of variants of its id and other fields until one gives such a boundary and a
last byte that is not zero. A profile can also code pictures or slice segments and leave them out of the stream,
and a picture left out whole adds no access unit.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Profile
     - Stream
   * - cut_vps
     - a legal 64x64 sequence, then VPSs 1 to 4 cut inside vps_max_layers_minus1,
       vps_reserved_0xffff_16bits, general_profile_compatibility_flag[8] and, in a VPS with timing and HRD
       parameters, dpb_output_delay_length_minus1
   * - cut_sps
     - the same sequence, then SPSs cut inside pcm_sample_bit_depth_chroma_minus1, transfer_characteristics,
       vui_time_scale, au_cpb_removal_delay_length_minus1 and du_cpb_removal_delay_increment_length_minus1
   * - cut_pps
     - the same sequence, then PPSs cut inside num_extra_slice_header_bits and at seven flags that follow other
       fixed-length elements
   * - pair_range
     - the same sequence, then six SPSs whose second element of a pair is out of range: PCM sample bit depths 8
       and 10 at 8 bits, 32x32 PCM blocks with 16x16 CTBs, 8x8 CTBs, a smallest transform as large as the
       smallest coding block, a width of 56 with 16x16 coding blocks, and 32x32 transforms with 16x16 CTBs
   * - msb_cycle_range
     - POC 0, 1, 2 and 4 with log2_max_pic_order_cnt_lsb_minus4 4; POC 2 and 4 carry a long-term entry with
       poc_lsb_lt 5, not used by the picture, whose delta_poc_msb_cycle_lt is 2^24 and 2^24 + 1
   * - ref_missing_poc
     - POC 0, 1 and 2 with POC 1 left out, so POC 2 names it beside POC 0
   * - slice_gap_pcm
     - two 48x16 pictures of three one-CTB PCM segments each, the middle segment of the second left out
   * - grey_persist
     - POC 0 to 3 with POC 0 and 1 left out; POC 2 names POC 1, and POC 3 names POC 2 and POC 1 and predicts
       from POC 1 through list modification
   * - dpb_full
     - 48x16 PCM pictures with sps_max_dec_pic_buffering_minus1 15: POC 0 to 15 keep every earlier picture,
       POC 16 keeps POC 0 and 2 to 15 and has two segments, the first left out, and POC 18 keeps the same
       pictures and copies POC 0 with skipped CUs

Two legal profiles are not in the committed set either: the top-level recovery tests write them at test time
(``TOP_RECOVERY_WRITTEN``) and compare them with ffmpeg. Each is one IDR picture at CTB 16 whose every CU is PCM
with 8-bit samples and pcm_loop_filter_disabled_flag 1, with SAO off, so every decoded sample equals the coded
one and a concealed CTU (mid-grey) is told from a decoded one. pcm_idr is 32x16 in one slice, pcm_segments
48x32 in two slices starting at CTBs 0 and 3.

The size column gives the coded size. The conformance window crops output_flags to 72x44 and conf_window to
96x58 in this draw. ffmpeg outputs 2 of the 6 pictures of output_flags, because two have pic_output_flag 0 and
the second IDR drops the two that still wait for output. Every stream is below 26 KB.

cra_curr, cra_curr_sps, cra_curr_lt and bla_curr break a constraint of the standard but are in the committed
set, because ffmpeg and libde265 decode every picture without a message and agree on all of them.

The variants draw other pictures than their base profiles, because the seed includes the profile name. They keep
clear of the decoders' disagreements listed under Checks, so their filtered pictures can be compared with ffmpeg,
while the base streams are compared with the reference model. In tile_motion every CTB beside a tile column
boundary in the P pictures has a motion edge on that boundary in the model's edge dump (12 of 12 in each stream),
which makes bS 1 there wherever neither side has coded luma residual. In bipred_same the model's motion dump
holds 22 bi-predicted PUs among 77 inter PUs, and the largest motion vector component is 7,229 samples.

PCM trace
~~~~~~~~~

With ``--pcm-trace`` the writer lists every PCM CU of the output pictures, one JSON object a line, with the
fields ``frame`` (output picture from 0), ``x``, ``y`` and ``size`` in luma samples, ``loop_filter_disabled``,
``shift_luma`` and ``shift_chroma`` (BitDepth minus PcmBitDepth), and the coded samples ``luma``, ``cb`` and
``cr`` in raster order. A CU with ``loop_filter_disabled`` true must appear in the output exactly as coded,
shifted left by its shift, so a testbench can use these samples as expected values that come from no decoder.
The writer refuses the trace for a profile whose pictures are not output in decoding order or are cropped.

Parameter sets inside a sequence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A picture of a plan can carry an SPS to send before it (the later pictures are coded with it), a PPS to send
before it, and a PPS to send before each of its slice segments but the first. Fixed slice starts (tile scan,
pictures without tiles or WPP) replace the drawn cuts, so a PPS can be placed between two given slices.
These drive sps_resent, pps_resent, sps_change, sps_change_vui and pps_change.

Checks
------

make_streams.sh fails unless every stream passes all of these checks:

* The writer runs without error and the stream is at most 40,000 bytes.
* ``ffmpeg -v error -i STREAM -f null -`` prints nothing and exits 0.
* libde265 (package libde265-examples, program libde265-dec265) decodes the stream without a warning. Its
  parser reports CABAC desynchronization and trailing-bit errors that ffmpeg passes silently, so it is the
  syntax check.
* With the in-loop filters off in both decoders (``-skip_loop_filter all`` and ``--disable-deblocking
  --disable-sao``), ffmpeg and libde265 produce the same pictures. For output_flags the frames of ffmpeg must
  appear in order among those of libde265, because libde265 ignores no_output_of_prior_pics_flag.
* wpp, tiles_uniform and tiles_explicit contain an emulation-prevention byte inside a substream that an entry
  point delimits.
* In wpp, pcm_bypass and pps_replace, every PCM CU coded with pcm_loop_filter_disabled_flag 1 comes out
  exactly as coded (shifted to the bit depth) in all three planes of the libde265 decode and in the luma plane
  of the ffmpeg decode. These samples are expected values that no decoder supplies. The chroma of ffmpeg is
  reported only, for the reason given below.
* sps_resent is not decoded by libde265, for the reason given in its row above.
* pps_resent, decoded whole by libde265 and without its PPS NAL units between slices by ffmpeg, gives the same
  pictures in both, with the filters on and off.
* A stream listed in dv/writer/model_only is still refused by ffmpeg. Such a stream is checked against the
  reference model alone, and apart from pps_resent its pictures have no independent reference.

With the filters on, the script reports whether ffmpeg and libde265 agree but does not fail, because ffmpeg is
the reference. In the committed set they disagree on ctb16, tiles_uniform, tiles_explicit, wpp,
slices_dependent, pcm_bypass, output_flags, inter_b and pps_replace. The disagreements were narrowed down with
the writer and the reference model (dv/model as it stood when these checks ran) as a third decoder:

* SAO of chroma samples in cu_transquant_bypass CUs and in PCM CUs with pcm_loop_filter_disabled_flag 1.
  ffmpeg modifies these samples, while libde265 and the model leave them as 8.7.3 requires. In the PCM checks
  ffmpeg changes 14 Cb and 31 Cr samples of the PCM CUs of wpp and 19 Cb and 17 Cr samples of pps_replace,
  and in three further draws with random PCM samples it changed 43 to 270 chroma samples per stream while
  libde265 and the model returned every sample as coded. A decoder that follows the standard cannot match
  ffmpeg on wpp, pcm_bypass and pps_replace.
* SAO next to slice boundaries when slice_loop_filter_across_slices_enabled_flag or the SAO flags differ
  between slices. The three decoders disagree in different ways.
* Chroma SAO in the last chroma column of a CTB with 16x16 CTBs, where ffmpeg reads an edge-offset neighbour
  before the chroma edge on top of the next CTB is deblocked. The reference model's document gives the
  order of calls that causes it. With chroma SAO off (wide_4096, ctb16_across) it cannot occur, and in seed 1
  of slices_dependent_across and output_flags_across it changes no sample.
* Loop filtering across tile boundaries, where libde265 differs from ffmpeg and the model.
* inter_b was not narrowed down. Its pictures have several slices, and ffmpeg and the model agree on it.
* Scaling lists coded in the PPS with 32x32 transforms in P pictures. Here libde265 differs from ffmpeg and
  the model even with the filters off, on some seeds of a scaling-list draw. Seed 1 of scaling_lists is not
  affected.

The first case was settled against the standard by the PCM samples, and the slice-boundary and 16x16 cases
by the clauses that the reference model's document cites, with a copy of the model that reproduces ffmpeg.
The others were not.

Results
~~~~~~~

make_streams.sh passes on the committed set (36 passed, 0 failed), and running it twice gives the same bytes.
With poc_wrap and poc_prev_tid0 added it passes with 38, filtered output equal in both new streams, and every
other profile gives the same bytes as before. ``dv/model/check_clips.sh`` finds the model equal to ffmpeg on
the two new streams.
After the profiles of record positions were added, the writer gave the same bytes as before for the 36
committed streams and the 16 earlier ``TOP_WRITTEN`` streams; make_streams.sh was not run again.
``dv/model/check_clips.sh`` finds the model equal to ffmpeg on all 10 streams added last (bipred_same to
pps_replace_luma_sao), and on writer_sps_resent.
With cra_curr, cra_curr_sps, cra_curr_lt and bla_curr added, make_streams.sh passes with 42, filtered output
equal in the four new streams, and every other profile (65, seed 1) gives the same bytes and access units as
before. A trial plan of plan_coded_order with a BLA picture at POC 8 after POC 0 to 3, not committed, gave the
same pictures in ffmpeg and libde265 with the filters off, and the model equalled ffmpeg with them on. In a
second trial the pictures after the BLA picture reused POC 2 and 3. ffmpeg then reported a duplicate POC and
output 6 of the 8 pictures, while libde265 output all 8, so a plan should keep the POCs after a BLA picture
apart from those before it.
The same checks, without the size limit, the EPB requirement and the PCM check, were run on seeds 1 to 30 of
every profile except bitdepth_mixed before the parameter-set profiles were added (690 streams). 672 passed.
The 18 failures are all scaling_lists seeds, where libde265 differs with the filters off, and in each of them
ffmpeg and the reference model give the same pictures with the filters on.

Status
------

Built: every module above, all 69 profiles (42 in the committed set), and make_streams.sh with its checks.
The committed set is made by make_streams.sh and passes it.

Not built: SEI, end-of-bitstream NAL units, leading pictures of BLA pictures, VPS timing and HRD, the range
extensions, 4:0:0, and damaged streams (the error campaign makes those). make_streams.sh is not part of
``make ci``, and .ci/run does not install libde265-examples.
