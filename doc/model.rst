Reference model
===============

The reference model is a transaction-level HEVC decoder in C++17 under ``dv/model``. It is written from
ITU-T H.265 (the Main and Main 10 profiles, 4:2:0 only) and from the error and concealment rules of the
interface specification, without reference to the RTL. It decodes an Annex B byte stream, writes the decoded
pictures, and dumps the transactions of each unit in the record formats of the RTL package, so the unit tests
take their expected values from it. ffmpeg is the independent check on pictures: every clean clip is decoded by
both and compared byte for byte.

``make model`` builds ``build/model/nv_model`` with ``g++ -O2`` (the fragment ``dv/model/model.mk``), and
``make check-clips`` runs ``dv/model/check_clips.sh`` over the clean clips.

Usage
-----

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Option
     - Output
   * - ``-o FILE``
     - the output pictures in the order of the bumping process of C.5.2 (pic_output_flag and
       NoOutputOfPriorPicsFlag honoured, RASL pictures of a CRA that starts the stream dropped, a CRA after an
       end of sequence discarding the pictures not yet output), cropped to the conformance window, as yuv420p
       or, when either bit depth exceeds 8, yuv420p10le. This is what ``ffmpeg -f rawvideo`` writes.
   * - ``--pics DIR``
     - one file per picture in decode order, ``pic_NNNN_poc_P.yuv``, in the format of ``-o``
   * - ``--memory FILE``
     - every picture in decode order in its memory format, uncropped: NV12 when both bit depths are 8,
       otherwise P010 (16-bit little endian, sample in the upper bits), luma rows then interleaved CbCr rows,
       pitch equal to the width
   * - ``--motion FILE``
     - the motion field of every picture in decode order, in the memory format of the specification (16-byte
       entries per 16x16 block, rows of 64 x ceil(width / 64) bytes, entries right of the picture zero)
   * - ``--dump DIR``
     - all transaction dumps below, plus ``recon_NNNN.yuv``, ``deblocked_NNNN.yuv`` and ``sao_NNNN.yuv`` per
       picture in decode order (planar, uncropped, 8-bit samples as bytes, deeper samples as 16-bit little
       endian)
   * - ``--bins``, ``--slices``, ``--errors``, ``--ctu FILE``
     - a single dump file
   * - ``--jobs FILE``
     - the host's jobs, one byte range of the stream per line (the first number is used): each job ends the
       picture in progress, and the job rules of the interface specification apply (below)
   * - ``--ctu-map FILE``
     - ``ctu`` per decoded CTU: POC, NAL unit offset, CtbAddrInTs, CtbAddrInRs, and the escaped byte offsets in
       the NAL unit where the CTU's slice data starts and ends (the damage generator places its edits with it)
   * - ``--pictures FILE``
     - ``pictures.txt`` alone (below)
   * - ``--no-loop-filter``
     - skips deblocking and SAO, to compare with ``ffmpeg -skip_loop_filter all`` when looking for a mismatch
   * - ``--predict IN OUT``
     - runs only the inter prediction of the decoder (8.5.3.3.3 and 8.5.3.3.4) on the pictures and PUs of the
       text file IN and writes an ``ipred`` record per PU to OUT; the record formats of IN are listed at the top
       of predict.cpp. Unit tests use it for references and motion that no clip holds
   * - ``--largest W H``
     - the job's largest picture: an SPS wider or taller is UNSUPPORTED on arrival and again at activation, as
       for the job's buffers in the interface specification (the damage campaign passes its jobs' sizes)
   * - ``--pitch BYTES``
     - the job's pitch: an SPS whose rows need more bytes (twice the width in P010) is UNSUPPORTED on arrival and
       again at activation (the damage campaign and the top-level references pass the testbench's pitch)
   * - ``--syntax FILE``
     - every named element of the VPS, SPS, PPS and slice segment headers as it is read: the stream byte offset
       and bit mask of its first bit, its bit position in the NAL unit, its name and value (the directed error
       tests place their byte edits with it)
   * - ``--stats``
     - counts of the coding tools met (part modes, transform skip, sign hiding, SAO types, explicit weights,
       temporal candidates, substreams and others), used to confirm what a clip covers

The exit status is 0 for a stream without errors, 1 when an error was found, and 2 for a usage or file error.

Decoding process
----------------

The model implements the decoding process of clause 8 and the parsing process of clause 9 for Main and
Main 10:

* NAL unit extraction with emulation-prevention removal (clause 7.4.2), VPS, SPS, PPS and slice segment
  headers, with range checks on the fields that bound the decoding process; the VUI, hrd_parameters( ) and
  the range extensions are read to reach the trailing bits, with the checks of the interface specification on
  them;
* POC (8.3.1), the reference picture set with short-term prediction and long-term pictures (8.3.2),
  reference picture lists with modification (8.3.4), explicit weights (7.4.7.3);
* CABAC (9.3): context initialization, the bit-serial arithmetic decoding engine with 9-bit registers,
  WPP storage and synchronization, dependent-slice storage, tiles, entry points checked in escaped bytes,
  PCM with re-initialization, end_of_subset_one_bit and byte alignment;
* coding quad tree, coding unit, prediction unit, transform tree, residual coding with sign data hiding and
  transform skip, cu_qp_delta and the QP derivation of 8.6.1 per coding unit;
* intra prediction (8.4.4.2) with substitution, filtering, strong smoothing and constrained intra prediction;
* merge with spatial, temporal, combined bi-predictive and zero candidates, AMVP with spatial scaling and the
  temporal candidate, interpolation and default and explicit weighted prediction (8.5.3);
* scaling with flat, default and coded scaling lists, transform skip, transquant bypass, the 4x4 DST and the
  4- to 32-point inverse transforms (8.6);
* deblocking (8.7.2) and SAO (8.7.3) with the slice, tile, PCM and bypass exclusions.

Motion for TMVP is kept per 4x4 block with the POC and long-term status of each reference, and read at the
16x16 positions of 8.5.3.2.8.

Errors and concealment
----------------------

Every check raises an error record of the class of the interface specification. The record is written to
``errors.txt`` and the decoding continues as the specification requires.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Class
     - Where the model finds it
   * - SYNTAX_RANGE
     - a checked header field, a motion vector difference, cu_qp_delta or coefficient level outside its range
       in clause 7.4 (a limit that joins fields at the element that completes it, such as PcmBitDepthC at
       pcm_sample_bit_depth_chroma_minus1 and the slice's Cb QP offset sum at slice_cb_qp_offset, except the
       picture size against MinCbSizeY, at the bit after the SPS's last element;
       delta_poc_msb_cycle_lt up to 2^(32 - log2_max_pic_order_cnt_lsb_minus4 - 4);
       log2_max_mv_length_horizontal up to 16 and log2_max_mv_length_vertical up to 15), an Exp-Golomb prefix
       longer than 32 bits, a coeff_abs_level_remaining prefix of 18 ones,
       a nonzero alignment bit, a last significant position outside the block; and the constraints of the
       interface specification on TemporalId, the level (Table A.8 and MaxDpbSize), the sub-layer ordering
       values of the VPS and the SPS, the bit rates and CPB sizes across the CPBs of hrd_parameters( ), the PCM
       block sizes, the conformance window and the size of the RPS; a BLA or CRA picture whose RPS marks an
       entry as used by the current picture (NumPicTotalCurr not 0, 7.4.7.2) is recorded at
       short_term_ref_pic_set_sps_flag of its first segment, ahead of any REF_MISSING record of the picture, and
       is decoded
   * - CABAC_OFFSET
     - the 9 bits read at an engine initialization are 510 or 511
   * - END_OF_SLICE
     - the segment reaches the next segment's first CTU (from the next VCL NAL unit's header, as the look-ahead
       gives it) or the picture end without end_of_slice_segment_flag, or end_of_subset_one_bit is 0
   * - RBSP_LEFTOVER
     - data other than zero bits and cabac_zero_words after the end of the segment, a substream that starts off
       its entry point or whose CTU reads into the next substream, more or fewer substreams than entry points, rbsp_trailing_bits( ) of a VPS, SPS or PPS
       that is not a stop bit followed by zero bits (only a last 1 bit when extension data follows)
   * - CTU_BITS
     - a CTU reads more than 5 x RawCtuBits / 3 bits of slice data
   * - TRUNCATED
     - a read beyond the end of the NAL unit, at the first bit of the element that it falls in; every flag of
       profile_tier_level( ) is an element, and general_reserved_zero_43bits is one
   * - REF_MISSING
     - an entry of RefPicSetStCurrBefore, StCurrAfter or LtCurr is not in the DPB, has another picture size or
       a TemporalId above the current picture's
   * - PARAM_SET
     - a slice names a PPS or SPS never received (a PPS that arrives before its SPS is kept unparsed and checked
       when a slice names it), the first slice of a picture that is not IRAP activates an SPS whose content
       differs from the active one, or a later slice segment of a picture names the picture's PPS after a PPS
       with that id and other content has arrived since the picture's first segment, even when the first
       content was sent again (the record is at slice_pic_parameter_set_id and the segment is dropped like
       any segment whose header fails)
   * - SLICE_ORDER
     - a segment starts before the next expected CTU, or a picture has no first slice segment; a later segment
       whose nal_unit_type, TemporalId, PPS id, no_output_of_prior_pics_flag, pic_output_flag, POC LSB, RPS
       and long-term syntax, slice_temporal_mvp_enabled_flag or collocated picture differs from the picture's
       first segment; a leading picture whose POC is not below its IRAP picture's, a trailing picture whose
       POC is not above it, a POC held by a decoded reference picture of the same sequence; with ``--jobs``
       also a second first slice segment in a job
   * - UNSUPPORTED
     - chroma format other than 4:2:0, a bit depth above 10

A failure in slice data drops the CTU in progress and aborts the slice. Its later dependent segments, and a
dependent segment after a segment whose header failed, are dropped without a further record. Decoding resumes
at the next independent segment. At the picture end every CTU that was not decoded is concealed: it is copied
from the co-located CTB of the concealment reference, the picture of the current RPS present in the DPB with
the nearest POC (the earlier one on a tie), or filled with mid-grey when there is none. A missing reference
is replaced in the lists by the concealment reference, or by a grey picture that stays in the DPB until an RPS
leaves it out. An entry whose picture is held but has another size or a higher TemporalId is replaced in the same
way, except that its grey picture fills only the list entry, and the held picture stays. A picture with a concealed CTU,
or with a damaged or missing picture in a reference picture list of one of its slices, is marked damaged in
``pictures.txt``; RPS entries that no list holds damage nothing. An error that conceals nothing
(a repeated slice that is skipped, a fault in a parameter set) does not mark the picture.

The model decides these details where the specification leaves them open:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Rule
   * - deblocking at a concealed CTU
     - no edge with a sample of a concealed CTU on either side is filtered
   * - SAO next to a concealed CTU
     - a concealed CTU counts as a slice with slice_loop_filter_across_slices_enabled_flag 0, so a decoded
       sample uses a concealed neighbour only when the neighbour precedes it and its own slice allows filtering
       across slices; the concealed CTU itself has SAO off
   * - motion of a concealed CTU
     - intra, so TMVP of later pictures finds no candidate there
   * - job boundaries
     - without ``--jobs`` a picture starts at every first_slice_segment_in_pic_flag, and a picture whose first
       segment is missing is not decoded. With ``--jobs`` a job whose VCL NAL units gave no accepted slice
       header is concealed whole, once an SPS has been active, from the most recently decoded picture (grey when
       there is none, it has left the DPB or has another size), with that picture's POC plus one (the previous
       TemporalId 0 POC plus one when there is none), PicOutputFlag 1 and the damaged flag, and the POC state is
       left alone. A first segment activates its PPS and SPS once slice_pic_parameter_set_id has passed its
       checks, even when the header fails later. A stream that starts at a picture that is not IRAP decodes it with
       its references missing.
   * - bit offset of a slice-data record
     - the position reached by the arithmetic decoder when the error is found; header records, their
       addresses and CTU_BITS records follow the Errors section of the interface specification
   * - POC of a record
     - 0 before slice_pic_order_cnt_lsb of the picture's first slice segment header, and the POC derived from
       that header from the element on (the records of its SLICE_ORDER checks and REF_MISSING included), as the
       register map gives it. A picture concealed whole keeps that POC in its records, and an IDR picture's is
       0 throughout
   * - a picture into a full DPB
     - when all 16 DPB slots hold reference pictures (generated grey ones included) after a picture is concealed
       whole or after the RPS of a decoded picture, the picture is written and output but not stored: the DPB is
       unchanged, and a later picture concealed whole does not take it as the most recent picture
   * - DPB of the POC check
     - the decoded pictures held for reference, of the current coded video sequence; a picture concealed whole
       and a grey picture made for a missing reference are left out
   * - a later segment's collocated picture
     - compared by POC with that of the picture's first P or B segment with TMVP on, after a missing
       reference has been replaced, so a missing collocated picture compares as its replacement

Dump formats
------------

Each dump file holds one record per line: a kind word, then the record's fields in hexadecimal, in the order of
the field declarations of the struct in the RTL package (the first declared, most significant field first).
Each field is masked to its width in the package, so a negative value appears as its two's complement. Packed
arrays are written from the highest index down. Files written with ``--dump DIR``:

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - File
     - For
     - Records
   * - ``nals.txt``
     - nv_bsdma
     - ``nal``: byte offset of the NAL unit header in the stream, nal_unit_type, TemporalId + 1, RBSP bytes
       (header included, trailing zero bytes and the final 03 after a cabac_zero_word dropped),
       emulation-prevention bytes removed; ``la``: ``lookahead_t`` of each VCL NAL unit (job 0), and a final
       record with ``job_end``
   * - ``bins.txt``
     - nv_cabac
     - one line per bin and per engine operation (below)
   * - ``slices.txt``
     - nv_hdr
     - ``pic`` and, with scaling lists, 125 ``scaling`` beats, then per segment ``slice``, ``weight`` and
       ``entry``, then ``pic_end``
   * - ``cu.txt``
     - nv_mvd
     - ``cu_pu_t`` records named ``pu``
   * - ``tu.txt``
     - nv_resid, nv_itq
     - ``tu`` (``tu_header_t``), ``coeff`` (``tu_coeff_t``), ``pcm`` (``tu_pcm_t``)
   * - ``pred.txt``
     - nv_intra
     - ``cu`` (``pred_cu_t``), ``tu`` (``pred_tu_t``)
   * - ``lf.txt``
     - nv_dbf
     - ``sao`` (``sao_param_t``), ``tu`` (``lf_tu_t``), ``cu`` (``lf_cu_t``)
   * - ``mv.txt``
     - nv_inter
     - ``pu`` (``mv_pu_t``)
   * - ``ipred.txt``
     - nv_inter
     - ``ipred``: the predicted samples of each inter PU, one for every ``pu`` record of ``mv.txt`` and in the
       same order (a concealed CTU's PU included, none for a CU cut by an abort): its luma rows, then its chroma
       rows as Cb and Cr pairs
   * - ``mf.txt``
     - nv_sao
     - ``mf`` (``mf_entry_t``), one per 16x16 block inside the picture, raster order in the CTB
   * - ``edges.txt``
     - nv_dbf
     - the four motion_edge beats of each CTU (``v_pu``, ``v_mv``, ``h_pu``, ``h_mv``), each one 128-bit hex
       word: bit 16 x c + s is edge column (row) c of the CTB's 8x8 grid, 4-sample segment s. PU beats flag
       prediction and coding block edges inside the picture; MV beats flag those of them with both sides
       inter where the motion rule of 8.7.2.4 gives 1
   * - ``resid.txt``
     - nv_itq, nv_intra
     - ``tu`` (``resid_tu_t``), then ``row`` beats of 8 residuals in raster order (rows 2i and 2i + 1 for a
       4x4 block), or the PCM samples for a PCM block
   * - ``errors.txt``
     - nv_ctl
     - ``err``
   * - ``pictures.txt``
     - top level
     - ``pic``: decode index, POC, damaged, concealed CTUs, PicOutputFlag, width, height, largest bit depth,
       not stored (1 for a picture that finds the DPB full)
   * - ``ctu_bits.txt``
     - statistics
     - CtbAddrInTs, CtbAddrInRs and slice-data bits of each decoded CTU

The stream files (cu, tu, pred, lf, mv, mf, resid, edges) are framed like the RTL streams: ``pic`` (POC),
``ctu`` (``ctu_info_t``), the CTU's records, ``ctu_end`` or ``abort``, and ``pic_end`` (POC). A CTU cut by an
abort keeps the tu, pred, lf and resid records of the transform blocks decoded before the failure, because the
streams carry them ahead of K_ABORT, and the TU headers of the cut CU have no ``last_in_cu``. The PUs of the cut CU
leave no cu, mv or ipred record. Concealed CTUs
appear where the front end issues them, before the next segment's first CTU and at the picture end, with
``concealed`` set and ``slice_addr_rs`` all ones. Their records are one inter CU of the CTB size (``pu`` with
inter_dir 1 and zero motion difference), a PRED_CU without PRED_TU and with DC luma modes, a zero LF_SAO of the
21 fields of ``sao_param_t``, an LF_CU with the slice QP, a ``mv_pu_t`` with list 0 on the concealment reference
and the size of the CTB's part inside the picture, its ``ipred`` record of that size, four zero motion_edge beats
and zero motion-field entries. The field values follow
the decisions of nv_ctu, nv_resid and nv_hdr where their documents make them:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Field
     - Value in the dumps
   * - ``x``, ``y`` of tu, pred tu, resid tu
     - luma position in the CTB, also for chroma blocks (the 8x8 parent for a 4x4 chroma block)
   * - ``tu_cmd_t.qp``
     - Qp' of the component, QpBdOffset included
   * - ``tu_cmd_t.intra_mode``
     - IntraPredModeY or IntraPredModeC, DC for PCM, 0 for inter
   * - ``num_groups``
     - groups that follow, saturated at 31
   * - ``coeff[k]``
     - TransCoeffLevel at x = k % 4, y = k / 4 of the group
   * - PCM samples
     - the coded pcm_sample values, not shifted to the bit depth
   * - ``pred_cu_t`` modes
     - luma_mode_1 to _3 are DC unless the CU is NxN intra; luma_mode_0 and chroma_mode are DC for inter and PCM
   * - ``cu_pu_t.inter_dir``
     - 1 list 0, 2 list 1, 3 bi, 0 for merge, skip and intra
   * - lf order
     - the LF_TU records of a CU precede its LF_CU; a PCM CU has one LF_TU with cbf 0
   * - transform tree absent
     - no tu, pred tu or resid record for skipped CUs and rqt_root_cbf 0
   * - ``ref_entry_t`` and ``ref_pic_t`` slots
     - the model does not allocate DPB slots; a reference is written as (grey, POC) with 32 bits for the POC
   * - ``mf_entry_t.poc_diff``
     - POC of the picture minus POC of the reference, clipped to -128..127

``slices.txt`` records:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Kind
     - Fields
   * - ``pic``
     - POC, p010, then the fields of ``pic_param_t`` from ``width`` to ``num_tile_rows`` in declaration order,
       then ``tile_col_start`` for each tile column and ``tile_row_start`` for each tile row, index 0 first; the
       host fields (job, stream, slot, buffers, pitch), ``refs`` and the concealment fields are not written
   * - ``slice``
     - ``slice_param_t`` in declaration order, with ``end_addr_ts`` from the next segment, and ``list0`` and
       ``list1`` as 16 (grey, POC) pairs each, index 15 first
   * - ``weight``
     - beat index (16 x list + ref_idx), then ``weight_t``; offsets as coded in 8-bit units (the chroma offset
       after the derivation of 7.4.7.3), weights including 1 << denominator
   * - ``entry``
     - entry number, entry_point_offset_minus1 + 1
   * - ``scaling``
     - beat index, then the 64-bit word of the AUX_SCALING beat (the coded lists in force, in the order of the
       parameter-set record)

``bins.txt`` has one line per engine step: the operation code of ``bin_op_e``, then two fields whose meaning
depends on it, then ivlCurrRange and ivlOffset after the step (the 9-bit registers of 9.3.4.3).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Fields
   * - 0 regular
     - context index (the ``CTX_*`` numbering of the package), bin
   * - 1 bypass
     - 0, bin; one line per bypass bin
   * - 3 terminate
     - 0, bin
   * - 4 raw
     - number of bits, value (PCM samples)
   * - 5 context init
     - SliceQpY, initType
   * - 6 engine init
     - 0, 0
   * - b align
     - 0, 0 (after pcm_alignment_zero_bit or the alignment after a terminate bin)

``errors.txt`` writes ``err`` with the fields of ``err_event_t`` except ``job`` (class, detail 0, SliceAddrRs,
CTU address in raster scan, NAL unit byte offset in the stream, bit position in the NAL unit counted from its
first header bit), then the POC and a comment.

Clean clips
-----------

``dv/tests/gen_clips.sh`` makes the clips of ``dv/tests/cases`` with ffmpeg's libx265 encoder from lavfi
sources (testsrc2, mandelbrot, and testsrc2 with a fade-in for weighted prediction). Each clip is a few
pictures of at most 6.7 KB. ffmpeg's decoded pictures are produced when the check runs and are not committed.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - Clips
     - Sizes
     - Coverage
   * - intra8_64x64, intra10_64x64, intra8_200x120, intra10_72x40
     - 64x64, 200x120, 72x40
     - intra 8 and 10 bits, sizes not multiples of 64, SAO, sign hiding
   * - intra8_qp22, intra10_qp22
     - 200x120
     - intra at QP 22 for the bins-per-cycle figure
   * - intra8_ctu16, intra8_ctu32_tskip, intra8_nosao_nodbk, intra8_nosignhide, intra8_cip
     - 72x40, 200x120
     - CTB 16 and 32, transform skip, loop filters off, sign hiding off, constrained intra prediction
   * - intra8_scaling, intra8_custom_lists, b8_custom_lists, b8_scaling_tskip
     - 200x120
     - default and coded scaling lists (with DC and prediction from other lists)
   * - intra8_lossless, b8_cu_lossless
     - 72x40
     - transquant bypass for every CU, and mixed with coded CUs
   * - p8_200x120, p10_72x40, b8_hier_200x120, b10_hier_72x40, b8_refs4_ctu16
     - 200x120, 72x40
     - P and hierarchical B, up to 4 references
   * - b8_amp, b8_nowpp_ctu32, b8_wpp_ctu16, b8_slices
     - 200x120, 72x40
     - AMP, WPP on and off with CTB 16 and 32, three slices per picture
   * - p8_weighted, b8_weighted, p10_weighted
     - 200x120, 72x40
     - explicit weighted prediction
   * - b10_sao_tmvp, b8_aq_qp_delta, b10_aq_qp_delta, b8_cip, b8_tu_depth, b8_offsets_deblock
     - 200x120, 72x40
     - TMVP, cu_qp_delta at 8x8 and 16x16 groups, constrained intra in inter pictures, transform depth 2 with
       16x16 TBs, chroma QP offsets and deblocking offsets
   * - b8_open_gop, b8_cra_start, p8_crop_100x60
     - 72x40, 100x60
     - CRA with RASL pictures, a stream starting at a CRA (RASL dropped), a conformance window

The encoder never emits tiles, PCM, dependent slices, long-term references or list modification; those come
from the bitstream writer, whose streams ``writer_*.hevc`` sit in the same folder and are checked the same way.

Status
------

Built: the whole decoding process of Main and Main 10 listed above, the error checks and concealment of the
specification, the NV12, P010 and motion-field memory formats, and the dumps above.

Tested with ``make check-clips``, which decodes every stream of ``dv/tests/cases`` with the model and with
ffmpeg 7.1. The 38 clean clips are identical byte for byte, and with ``--no-loop-filter`` the model also matches
``ffmpeg -skip_loop_filter all`` on all 38. Of the 24 writer streams present when this was run, 17 are
identical, ``writer_bitdepth_mixed`` is refused by ffmpeg by design and is only decoded (without error), and 6
differ only after the in-loop filters (with the filters off the model matches ffmpeg on all 6):

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Streams
     - Cause of the difference
   * - writer_ctb16, writer_output_flags
     - SAO next to a slice whose slice_loop_filter_across_slices_enabled_flag differs. In the CTB modification
       process (ITU-T H.265 clause 8.7.3.2) a neighbouring sample of another slice sets edgeIdx to 0 when the
       earlier of the two samples in decoding order is the current one and the neighbour's slice has the flag
       0, or when the neighbour is the earlier and the current slice has the flag 0. The model applies this
       rule. A model changed to use the current CTB's flag for every neighbour matches ffmpeg on both streams.
   * - writer_pcm_bypass, writer_wpp, writer_pps_replace
     - ffmpeg applies chroma SAO to samples of transquant-bypass CUs and of PCM CUs with
       pcm_loop_filter_disabled_flag 1. Clause 8.7.3.2 leaves saoPicture unmodified at a sample whose
       pcm_loop_filter_disabled_flag and pcm_flag are both 1 or whose cu_transquant_bypass_flag is 1, for
       every colour component. The model leaves them unchanged and matches libde265 on writer_pcm_bypass.
   * - writer_slices_dependent
     - the order of deblocking and SAO with 16x16 CTBs. Clause 8.7.1 applies SAO (8.7.3) to the picture that
       the deblocking of 8.7.2 has finished. With 16x16 CTBs ffmpeg deblocks the chroma edge on top of a CTB
       only when it deblocks the next CTB to the right, and it applies SAO to a CTB before that happens for
       the CTB to its right (last CTB row) or below and to its right (other rows). An edge-offset neighbour
       next to that edge in the first chroma column of that CTB is then read before the edge is deblocked,
       so only samples in the last chroma column of a CTB are affected. With larger CTBs the first chroma
       columns of a CTB are deblocked with the CTB itself. In this stream the order changes one Cb and one Cr
       sample of POC 2 at chroma (31, 40). With the neighbour at (32, 40) deblocked (Cb 135, Cr 4) the model
       gives 133 and 3, and with the value before deblocking (Cb 133, Cr 3) ffmpeg's 128 and 0 follow.
       libde265 agrees with the model at that sample. The slice-flag rule above changes no sample of this
       stream.

Both rules were tested together on a throwaway copy of the model that takes ffmpeg's slice-flag rule and
reads a chroma neighbour before the deblocking of its edge wherever ffmpeg's order of deblocking and SAO calls
(raster order, 16x16 CTBs) would. That copy equals ffmpeg byte for byte on the eight committed streams with
16x16 CTBs and on seeds 2 to 13 of ctb16, slices_dependent and output_flags (36 streams), where the order
accounts for 0 to 13 chroma samples a stream. Every difference between the model and ffmpeg on writer_ctb16,
writer_output_flags and writer_slices_dependent is therefore one of these two departures.

The top-level tests of these six streams, and of writer_bitdepth_mixed, take their pictures from the model
(``dv/top/model_pictures``). The writer also emits variants of them that avoid the conditions above (the
``_across`` and ``_luma_sao`` profiles of the bitstream writer), and these are compared with ffmpeg.

A mismatch that the project accepts is listed in ``dv/known_issues`` as ``model/<stream> <reason>``, and the
check then reports it without failing. The output order, pic_output_flag and no_output_of_prior_pics_flag of
writer_output_flags match ffmpeg: with the SAO rule changed as above, the model's output of that stream is
identical to ffmpeg's.

Tiles with uniform and explicit spacing, WPP, several slices and dependent slices per picture, PCM at several
PCM bit depths with and without loop filtering, loop filtering across tiles and slices on and off,
emulation-prevention bytes inside substreams, long-term references with and without the POC MSB, list
modification, pic_output_flag, and P and B pictures of skipped CUs with TMVP were also checked once with 600
streams from a throwaway generator (300 intra, 300 with inter pictures, SAO off), all identical to ffmpeg.
With tiles and WPP enabled together the model starts a substream at every CTB row of every tile and
synchronizes from the CTB above and to the right, as it reads clauses 7.3.8.1 and 9.3.1. ffmpeg and libde265
decode such streams differently from the model and from each other, so that combination has no independent
check.

Damaged streams (random bit flips, truncations and deleted byte runs of the clips and of the throwaway streams,
on fixed seeds) were decoded by a build with the address and undefined-behaviour sanitizers. The final build
ran 2,100 of them, 1,100 with every dump enabled, without a fault or hang; earlier runs had found an undefined
shift, a freed generated reference and a stale bit reader, which are fixed. In the one damaged stream compared
with ffmpeg by hand, every picture that references no damaged picture matched.

Not tested: the dumps have been read only by eye, and no unit testbench consumes them yet; the handling of
no_output_of_prior_pics_flag at an IDR that changes the picture size has not been compared with ffmpeg.

Parameter sets sent again were checked on the writer streams writer_sps_resent and writer_pps_resent. The first
is identical to ffmpeg. ffmpeg refuses the second, because it rejects any PPS between two slice segments of a
picture, even an unchanged one. The model's decode of it is equal to libde265's with the filters on, and to
ffmpeg's decode of the same stream with the PPS NAL units between segments removed. With the PARAM_SET rule
for a PPS changed inside a picture, ``make check-clips`` gives 66 identical, 6 known issues and 2 not compared
(writer_bitdepth_mixed and writer_pps_resent).

The job rules (``--jobs``) were added for the damage campaign and have been run on its 1,000 streams and on
the error-class clips of the top-level suite, where they are compared with the design. After they were added,
``make check-clips`` still passed (55 identical, 6 known issues, 1 not compared).

The constraints of the standard that the interface specification lists (levels, TemporalId, sub-layer ordering,
trailing bits, the comparison of a picture's later segments with its first, POC order) were added with the
VPS, VUI and extension parsing. With them ``make check-clips`` gives 66 identical, 6 known issues and 2 not
compared, so no clean clip raises a record. Every legal profile of the bitstream writer was drawn on seeds 1 to
6 and decoded by the model without a record (a throwaway loop over ``hevc_writer.py``, not a make target). The
directed top-level tests of the new checks take their expected records from the model, and their byte edits
were placed with ``--syntax``.

The checks of the second detection round (nuh_layer_id against vps_max_layer_id, the VPS of an activated SPS,
a gap after a cleanly ended segment and the job's pitch) were run the same way: every clip of
``dv/tests/cases`` with the testbench's job boundaries, buffers and pitch, and every legal writer profile on
seeds 1 to 6, gave no record. A gap and a missing VPS are only recorded, and the segment or picture is decoded
as before, so the model's pictures change only where a picture is refused for the pitch, or where a RASL
segment follows a started picture of its job and is now refused instead of skipped.

The element positions of the SPS limits and profile_tier_level( ) flags, the bound of delta_poc_msb_cycle_lt,
the POC of records and the pictures that are not stored were added together. ``make check-clips`` then gave 66
identical, 6 known issues and 2 not compared, and the model's decode of every clip of ``make top-model-refs``
kept its pictures, its output and its records, except the POC of records: REF_MISSING and the records of a
first slice segment header after its POC (or of an IDR picture) now carry the picture's POC in 12 of those
clips. The writer streams of the new directed tests were also written without their lost parts and decoded by
both: the model equals ffmpeg on ``slice_gap_pcm``, ``ref_missing_poc``, ``grey_persist`` and ``dpb_full``, and
its decode of the damaged ``dpb_full`` equals ffmpeg's decode of the whole stream on every picture but the one
concealed.

The record POC of a picture concealed whole, the position of the picture size against MinCbSizeY, the VPS and
HRD order checks and the grey entry for an unusable held picture were then brought to the specification.
``make check-clips`` gave 69 identical, 6 known issues and 2 not compared. Of the clips of ``make
top-model-refs`` only the records of 10 changed, and no picture: the POC of a record at or after
slice_pic_order_cnt_lsb, also in pictures concealed whole, and the bit of the MinCbSizeY check. The streams of
the nv_hdr tests element_ranges, element_runs and ptl_truncated, decoded by the model, give the class and bit
of every parameter-set record that their generator lists.

The NumPicTotalCurr check of BLA and CRA pictures was then added. ``make check-clips`` gave 71 identical, 6 known
issues and 2 not compared. The model's records, pictures.txt and output of every stream of ``make
top-model-refs`` (165 streams), of the nv_hdr suite's directed streams and the recovery clips, and of the 1,000
streams of the damage campaign's seed-1 draw (decoded with their jobs, buffers and pitch) were compared with
those of the model before the check, and none changed.

The writer streams cra_curr, cra_curr_sps, cra_curr_lt and bla_curr, which break that rule on purpose, were then
added to dv/tests/cases. The model must record errors on the streams listed in dv/writer/with_records and still
give ffmpeg's pictures, and ``make check-clips`` gave 75 identical, 6 known issues and 2 not compared.
