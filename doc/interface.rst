Northing-VDEC interface specification
=====================================

Northing-VDEC decodes HEVC Main and Main 10 access units from Annex B byte streams in memory into NV12 or
P010 pictures in memory. The host queues jobs through a 32-bit AXI4-Lite slave, and all memory traffic goes
over one 256-bit AXI4 master. This document specifies what is seen at the ports and registers, fully enough to
verify the block from them.

Parameters and builds
---------------------

Two builds come from one RTL through the parameters of ``nv_vdec``.

============== ===== ===== ====================================================
parameter      large small meaning
============== ===== ===== ====================================================
NUM_STREAMS    16    4     stream contexts (context areas and state tables)
MAX_PIC_WIDTH  4096  1920  largest luma width, and the width of line buffers
MAX_PIC_HEIGHT 2176  1088  largest luma height
MAX_BIT_DEPTH  10    8     largest luma and chroma bit depth
============== ===== ===== ====================================================

Both builds accept CTB sizes 16, 32 and 64, a minimum coding block of 8, transform sizes 4 to 32, PCM,
transquant bypass, tiles, WPP, dependent slices, long-term references, and luma and chroma bit depths that
differ (each from 8 to MAX_BIT_DEPTH). A stream outside its build is refused with an UNSUPPORTED record.

Ports
-----

=================== ====== ======= ==========================================================
port                dir    width   description
=================== ====== ======= ==========================================================
i_clk               in     1       the only clock, 320 MHz
i_rst_n             in     1       synchronous active-low reset, also ARESETn of both buses
s_axil_aw*          in/out         AXI4-Lite write address (awaddr 16 bits, awprot ignored)
s_axil_w*           in/out         AXI4-Lite write data (32 bits, wstrb)
s_axil_b*           in/out         AXI4-Lite write response (bresp)
s_axil_ar*          in/out         AXI4-Lite read address (araddr 16 bits, arprot ignored)
s_axil_r*           in/out         AXI4-Lite read data (rdata 32 bits, rresp)
o_irq               out    1       interrupt, level, registered
m_axi_aw*           out/in         AXI4 write address: awid 4, awaddr 40, awlen 8, awsize, awburst, awcache, awprot
m_axi_w*            out/in         AXI4 write data: wdata 256, wstrb 32, wlast
m_axi_b*            in/out         AXI4 write response: bid 4, bresp
m_axi_ar*           out/in         AXI4 read address: arid 4, araddr 40, arlen 8, arsize, arburst, arcache, arprot
m_axi_r*            in/out         AXI4 read data: rid 4, rdata 256, rresp, rlast
=================== ====== ======= ==========================================================

Each port name carries its direction as a prefix (``i_s_axil_awvalid``, ``o_m_axi_arid``). There is no
write ID or user signal on AXI4-Lite, and the master drives awcache and arcache 4'b0011, awprot and arprot
3'b000, awsize and arsize 3'b101 and awburst and arburst INCR.

Clock and reset
---------------

The subsystem has one clock domain and one reset. While i_rst_n is low every valid and ready output of both
buses is low and o_irq is low. All control state returns to its reset value: the job queue, the completion and
error FIFOs, every stream context and DPB, and every register of the register map. RAM contents are not reset,
and no logic reads a RAM word before writing it in the current picture or job. The first cycle after i_rst_n
rises accepts a register access (awready, wready and arready may be high in that cycle), and a job committed in
that cycle is queued. Because the buses share the reset, no transfer of either bus is in flight across a reset.

Register map
------------

.. include:: regmap.rst

Jobs
----

A job holds one access unit of one stream. The host writes the job record into JOB_W0 to JOB_W11 and writes
JOB_COMMIT. Jobs are dispatched in commit order while CTRL.ENABLE is set and complete in the same order. A job
completes after the last write response of its picture, or when it ends without a picture (an access unit of
parameter sets only, a skipped RASL picture, a refused stream). A finished job waits for room in the completion
FIFO, and the wait does not count toward the job limit.

The job record names the stream, a 16-bit tag that the decoder only echoes, flags, the first bitstream
descriptor and the buffers. The NEW_SEQUENCE flag discards the stream's parameter sets, DPB and POC state before
the job starts. Inside the decoder a job in flight is identified by its queue slot, never by its tag, and a
reference picture is taken as still being written only while the job that writes it has not completed. A host
may therefore repeat tags freely.

A bitstream descriptor gives a buffer, its length, the next descriptor and a LAST flag, so an access unit may
span several buffers. A job follows at most 64 descriptors. A 65th descriptor (a BUS record with detail 3), or a
SLVERR or DECERR on a descriptor read (detail 1), ends the job's bitstream at that point, and decoding continues
as for a truncated access unit.

Output order is the host's. The completion record carries the POC, the DPB slot of the picture, the slots that
its RPS releases, PicOutputFlag, IRAP and NoOutputOfPriorPicsFlag, the conformance window and the stream's
sps_max_num_reorder_pics and latency limit, from which the host bumps pictures as C.5.2 of the standard does.
The conformance window is not applied in memory.

Errors
------

Each error found produces one record in the error FIFO with the stream, tag, POC, slice segment address, CTU
address, NAL unit byte offset in the job, RBSP bit offset in the NAL unit, class, source unit and a detail code.
Records are written in the order in which the units raise their errors. Each unit works through the jobs in
order, so the records of one source unit are in job order, but the front-end units can work on neighbouring
jobs at once and the records of different units may interleave across jobs. Decoding never waits for room in
the error FIFO. A record for a full FIFO is dropped and counted in ERR_DROPPED, and IRQ_STATUS.ERROR_DROPPED is
set.

A record from a slice segment header gives the segment's SliceAddrRs as its slice segment address and the
segment's slice_segment_address as its CTU address. Both are 0 when the failing element comes before
slice_segment_address, and for a record from a parameter set. A record from slice data gives the slice and CTU
being decoded. A segment whose address is not after the previous segment's fails at its slice_segment_address.
When the previous segment of the picture ended with end_of_slice_segment_flag and passed its trailing checks, a
segment that starts later than the CTU after it (in tile scan) also gives SLICE_ORDER at its
slice_segment_address, because a segment between them was lost. That record does not refuse the segment: it is
decoded, and the CTUs of the gap are concealed. A
CTU_BITS record gives the bit position that the arithmetic decoder had reached when the CTU began, however far
into the CTU the excess is found.

================ ===== ==========================================================================================
class            value raised when
================ ===== ==========================================================================================
SYNTAX_RANGE     0     a syntax element or a value derived from it lies outside the range the standard allows
CABAC_OFFSET     1     the 9 bits read at arithmetic decoder initialization are 510 or 511
END_OF_SLICE     2     a slice segment reaches the next segment's first CTU or the end of the picture without
                       end_of_slice_segment_flag, or a substream ends without end_of_subset_one_bit
RBSP_LEFTOVER    3     bits other than rbsp_slice_segment_trailing_bits and cabac_zero_words follow the end of a
                       slice segment, or a substream ends at another escaped byte position than its entry point
CTU_BITS         4     one CTU consumes more than 5 x RawCtuBits / 3 bits of slice data
TRUNCATED        5     a NAL unit ends before its syntax does
REF_MISSING      6     an RPS entry names a picture that is not in the DPB, or one whose size differs from the
                       current picture's
PARAM_SET        7     a slice names a PPS or SPS that was never received, an IRAP picture activates an SPS
                       whose VPS was never received, an active parameter set changes where the standard forbids
                       it, or a PPS limit that depends on the SPS (tile geometry among them) fails when the pair
                       is activated for a picture
SLICE_ORDER      8     a slice segment address is not after the previous segment's, or leaves a gap after a
                       segment that ended cleanly, a picture's first slice segment is missing, or a segment in the
                       job starts a second picture or carries another POC or PPS id than the picture's
UNSUPPORTED      9     profile, chroma format, bit depth or picture size outside the build, or a picture that
                       exceeds the job's buffers or whose rows exceed the job's pitch
WATCHDOG         10    a CTU exceeded CTU_LIMIT cycles in the front end (not counting cycles held by a full
                       output stream), or a job exceeded JOB_LIMIT
BUS              11    an AXI read or write returned SLVERR or DECERR, or a write beat fell outside the job's
                       buffers and was dropped
================ ===== ==========================================================================================

A header error gives the first bit of the failing element. The elements are those of the syntax tables of the
standard, with the flags after sps_extension_present_flag and pps_extension_present_flag read as the range
extension flag and then one 7-bit element (sps_extension_7bits, pps_extension_7bits), so a unit that ends inside
them is TRUNCATED at the range extension flag or at the bit after it. The elements of a slice segment header are checked in
syntax order, so a segment with first_slice_segment_in_pic_flag equal to 0 whose picture has no accepted first
segment is recorded as SLICE_ORDER at that flag (bit 16) before its slice_pic_parameter_set_id is looked at. A
REF_MISSING record gives the first bit of short_term_ref_pic_set_sps_flag, where the RPS syntax of the picture's
first slice segment begins, whichever short-term or long-term entry names the missing picture. A BLA or CRA
picture whose RPS marks an entry as used by the current picture is SYNTAX_RANGE at the same bit, checked like
REF_MISSING once the first segment's header has passed its other checks. Neither record refuses the segment: the
slices of such a picture are I slices, which use no reference, and it is decoded.
A BLA picture, or a CRA picture with NoRaslOutputFlag equal to 1, holds no picture for that entry, so the entry
also gives REF_MISSING, recorded after the SYNTAX_RANGE record.

A front-end error aborts the slice: every unit drops the CTU in progress, the bitstream skips to the next NAL
unit, and decoding resumes at the next independent slice segment. Every CTU of the picture that was not decoded
is concealed, so each CTU of each picture is written exactly once. A concealed CTU is copied from the co-located
CTU of the concealment reference (the DPB picture in the RPS with the nearest POC, the earlier one on a tie), or
filled with mid-grey (128, or 512 for 10 bits) when there is none. Its motion is stored as intra. A picture that
has a concealed CTU, or one of whose slices has a damaged or missing picture in RefPicList0 or RefPicList1, is
marked damaged in its completion record. Every BUS event of a job, recorded or dropped, also marks its picture
damaged, because a failing read fed the decode zeros and a failing or dropped write left its samples, reference
copy or motion field unknown in memory. Its damage carries through the DPB as that of a concealed picture. An RPS entry that no list of the picture holds (a picture of I slices
only, an entry of RefPicSetStFoll or LtFoll, or one beyond num_ref_idx_active) damages nothing.

An RPS entry of RefPicSetStCurrBefore, StCurrAfter or LtCurr that names a missing picture (REF_MISSING) is
replaced by the concealment reference, or, when there is none, by a mid-grey picture generated as in 8.3.3.2.
The generated picture has the POC of its RPS entry (only the LSBs for a long-term entry without
delta_poc_msb_present_flag) and is a long-term picture when the entry is in RefPicSetLtCurr. It stays in the DPB
as a reference picture until the RPS of a later picture leaves it out, as a decoded picture would. A later
picture that names the same POC therefore finds it and gives no second REF_MISSING record, and its list entry
still marks that picture damaged. An entry whose picture is held but has another size or a higher TemporalId gets
no generated picture: its mid-grey list entry stands in for the held picture, which the RPS keeps. A generated
picture has no samples or motion in memory. As the collocated picture it gives no temporal candidate, as the
concealment reference it gives mid-grey, and no completion record names it, neither in the DPB slot field nor in
a release mask.

A picture whose only slice header is damaged, so that the job has slice data but no valid slice header, is
concealed whole from the stream's active SPS and the most recent picture of its DPB, and completes with the
status decoded, the damaged flag set, and the POC of that picture plus one. It takes a DPB slot as a short-term
picture. When no DPB slot of its stream is free, it is written to its output buffers as usual but not stored in
the DPB. The DPB is then unchanged, so no held picture is evicted and later pictures that name the held pictures
still find them, and the completion record has COMP_W2[7] (not stored) set and its DPB slot and release mask 0. A
decoded picture whose RPS keeps all 16 pictures of the DPB, which only a damaged stream can give, is handled in
the same way.

No edge that has a sample of a concealed CTU on either side is deblocked, whichever CTU the edge belongs to. For
SAO a concealed CTU counts as a slice of its own with slice_loop_filter_across_slices_enabled_flag equal to 0, and
its own samples take no SAO.

The PPS that a picture's first slice segment names, and the SPS that this PPS names, become active once
slice_pic_parameter_set_id has passed its PARAM_SET checks, since 7.4.2.4.2 activates a parameter set when a slice
segment refers to it. They stay active when a later element of the same header fails. A picture whose only slice
header fails after that point is therefore concealed whole as above, also when the stream has decoded no picture
before it. It is then mid-grey and takes the POC of the previous picture with TemporalId 0 plus one, which is 1 at
the start of a stream.

A slice segment is refused when its header fails, when it starts at or before a CTU already decoded (a repeated
segment among them), and when it differs from its picture's first segment (SLICE_ORDER, another PPS id or POC
included). A refused segment ends its slice. The dependent segments that follow it are dropped without a record
until an independent segment is accepted, and their CTUs are concealed.

A CTU watchdog expiry aborts the slice like a front-end error. A job-limit expiry ends its own job. When the job
is still in the front end, the bitstream fetch stops, the rest of the picture is concealed and the job completes
with status aborted. The job's data then ends wherever the fetch stood, so after the WATCHDOG record no bitstream
error of that job is recorded. When it has left the front end, the back end finishes it and only the record is written.
Every expiry is handled within 20,000 cycles.

Constraints of the standard
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Besides the range of each element, the decoder checks the constraints below, which every conforming Main or
Main 10 stream meets. A failure gives one record of the class shown, and the NAL unit is then handled as after
any other error of its kind: a parameter set that fails is discarded, a slice segment whose header fails is
not decoded (except at the RPS checks of a picture's first segment, above), and a failure in slice data aborts
the slice. Bit positions count from the first bit of the NAL
unit header, so nal_unit_type begins at bit 1, nuh_layer_id at bit 7 and nuh_temporal_id_plus1 at bit 13. A
position that names an element is the first bit of that element. A NAL unit whose header fails is dropped before
it counts as slice data, so a job whose only slice segment fails there completes without a picture. NAL units
with nuh_layer_id above 0 that pass the check below are ignored, as by any Main decoder.

NAL unit header and parameter sets:

============= =========================================== ======================================================
class         position                                    requirement
============= =========================================== ======================================================
SYNTAX_RANGE  bit 7                                       nuh_layer_id is at most the largest vps_max_layer_id of
                                                          the VPSs that the stream has received since its first
                                                          job or NEW_SEQUENCE (not checked before its first VPS)
SYNTAX_RANGE  bit 13                                      TemporalId is 0 in an IRAP picture (nal_unit_type 16
                                                          to 23), a VPS and an SPS, and not 0 in a TSA or STSA
                                                          picture (nal_unit_type 2 to 5)
SYNTAX_RANGE  general_level_idc                           general_level_idc of a VPS or an SPS is a level of
                                                          Table A.8 (30, 60, 63, 90, 93, 120, 123, 150, 153,
                                                          156, 180, 183, 186 or 255)
SYNTAX_RANGE  the nesting flag                            sps_temporal_id_nesting_flag is 1 when
                                                          sps_max_sub_layers_minus1 is 0, and
                                                          vps_temporal_id_nesting_flag is 1 when
                                                          vps_max_sub_layers_minus1 is 0
SYNTAX_RANGE  pic_width_in_luma_samples                   the width squared is at most 8 x MaxLumaPs
SYNTAX_RANGE  pic_height_in_luma_samples                  the height squared is at most 8 x MaxLumaPs, and
                                                          PicSizeInSamplesY at most MaxLumaPs
SYNTAX_RANGE  conf_win_right_offset                       2 x (conf_win_left_offset + conf_win_right_offset) is
                                                          below the width
SYNTAX_RANGE  conf_win_bottom_offset                      2 x (conf_win_top_offset + conf_win_bottom_offset) is
                                                          below the height
SYNTAX_RANGE  sps_max_dec_pic_buffering_minus1[i]         sps_max_dec_pic_buffering_minus1[i] + 1 is at most
                                                          MaxDpbSize and the value is not below that of
                                                          sub-layer i - 1
SYNTAX_RANGE  vps_max_dec_pic_buffering_minus1[i]         the value is not below that of sub-layer i - 1
SYNTAX_RANGE  sps_max_num_reorder_pics[i]                 sps_max_num_reorder_pics[i] is at most
                                                          sps_max_dec_pic_buffering_minus1[i] and not below the
                                                          value of sub-layer i - 1
SYNTAX_RANGE  vps_max_num_reorder_pics[i]                 vps_max_num_reorder_pics[i] is at most
                                                          vps_max_dec_pic_buffering_minus1[i] and not below the
                                                          value of sub-layer i - 1
SYNTAX_RANGE  bit_rate_value_minus1[i]                    for i above 0, bit_rate_value_minus1[i] is above
                                                          bit_rate_value_minus1[i - 1] of the same
                                                          sub_layer_hrd_parameters( ), and likewise
                                                          bit_rate_du_value_minus1[i]
SYNTAX_RANGE  cpb_size_value_minus1[i]                    for i above 0, cpb_size_value_minus1[i] is at most
                                                          cpb_size_value_minus1[i - 1], and likewise
                                                          cpb_size_du_value_minus1[i]
SYNTAX_RANGE  log2_diff_max_min_luma_coding_block_size    CtbLog2SizeY is 4 to 6
SYNTAX_RANGE  log2_min_pcm_luma_coding_block_size_minus3  Log2MinIpcmCbSizeY is at least Min(MinCbLog2SizeY, 5)
SYNTAX_RANGE  num_negative_pics                           num_negative_pics of an st_ref_pic_set( ), in an SPS
                                                          or a slice segment header, is at most
                                                          sps_max_dec_pic_buffering_minus1[sps_max_sub_layers_minus1]
SYNTAX_RANGE  num_positive_pics                           num_positive_pics is at most that value less
                                                          num_negative_pics
RBSP_LEFTOVER the bit after the last element parsed       rbsp_trailing_bits( ) of a VPS, SPS or PPS is a 1 bit
                                                          followed by zero bits to the end of the NAL unit
SYNTAX_RANGE  the bit after the last element of the SPS   pic_width_in_luma_samples and
                                                          pic_height_in_luma_samples are multiples of MinCbSizeY
                                                          (7.4.3.2.1), checked once the SPS is read, where
                                                          MinCbSizeY is known
============= =========================================== ======================================================

MaxLumaPs comes from the level that the parameter set itself declares (Table A.8 of the standard, where level
8.5, general_level_idc 255, has the picture limits of level 6.2). The largest side is the integer part of the
square root of 8 x MaxLumaPs.

================== ========== ============
general_level_idc  MaxLumaPs  largest side
================== ========== ============
30                 36,864     543
60                 122,880    991
63                 245,760    1,402
90                 552,960    2,103
93                 983,040    2,804
120, 123           2,228,224  4,222
150, 153, 156      8,912,896  8,444
180, 183, 186, 255 35,651,584 16,888
================== ========== ============

MaxDpbSize follows A.4.2 with maxDpbPicBuf 6: it is 16 when PicSizeInSamplesY is at most MaxLumaPs / 4, 12 when
at most MaxLumaPs / 2, 8 when at most 3 x MaxLumaPs / 4, and 6 above (the quotients rounded down). A profile
outside the build is UNSUPPORTED at the first bit of general_level_idc, where the profile and its compatibility
flags are known. Where vps_extension_flag is 1, or an extension flag of an SPS or PPS other than its range extension flag is 1, the
rest of the NAL unit is extension data, and only its last 1 bit is required. A unit that ends at its last
element, or whose extension data holds no 1 bit, fails at the bit after that element, which is then the end of
the unit. The limits of a PPS that depend on its SPS are checked at
activation as before, as PARAM_SET. A width or height beyond the build or the job's largest picture is
UNSUPPORTED at pic_width_in_luma_samples or pic_height_in_luma_samples, ahead of the level checks of the same
element, and is checked again when a picture activates the SPS, at slice_pic_parameter_set_id, because a later
job may have smaller buffers. The same holds for a row that needs more bytes than the job's pitch
(pic_width_in_luma_samples bytes in NV12, twice that in P010): it is UNSUPPORTED at bit_depth_chroma_minus8, where
the output format is known, ahead of the other checks of that element, and again at slice_pic_parameter_set_id.
The VPS that the SPS names must have been received when an IRAP picture's first slice segment names the PPS
(7.4.2.4.2 requires it to be available before its activation). A missing VPS gives PARAM_SET at
slice_pic_parameter_set_id, and the picture is still decoded, because decoding needs nothing of the VPS.

Slice segment header. The values that 7.4.7.1 requires to be the same in every slice segment header of a
picture are compared, in each later segment, with those of the picture's first segment. The NAL unit header
fields are compared in every later segment, dependent segments included, once first_slice_segment_in_pic_flag
is read as 0 in a picture with an accepted first segment. The other fields are compared in independent
segments.

============= =========================================== ======================================================
class         position                                    requirement
============= =========================================== ======================================================
SLICE_ORDER   bit 1                                       nal_unit_type equals the first segment's
SLICE_ORDER   bit 13                                      TemporalId equals the first segment's
SLICE_ORDER   that element                                no_output_of_prior_pics_flag, pic_output_flag,
                                                          slice_pic_order_cnt_lsb and
                                                          slice_temporal_mvp_enabled_flag equal the first
                                                          segment's
SLICE_ORDER   short_term_ref_pic_set_sps_flag             short_term_ref_pic_set_sps_flag,
                                                          short_term_ref_pic_set_idx or the values of
                                                          st_ref_pic_set( ), num_long_term_sps,
                                                          num_long_term_pics and every long-term entry equal the
                                                          first segment's
SLICE_ORDER   collocated_ref_idx                          the collocated picture equals that of the first P or B
                                                          segment of the picture with
                                                          slice_temporal_mvp_enabled_flag 1
============= =========================================== ======================================================

The collocated picture is compared by its POC, not by collocated_from_l0_flag and collocated_ref_idx, because
the reference picture lists may differ between slices. When collocated_ref_idx is inferred, the record is at
the bit where it would begin. The reference picture set and the long-term entries are compared by their values,
and any difference is recorded at the first bit of short_term_ref_pic_set_sps_flag, as for REF_MISSING.

The other checks of the slice segment header:

============= =========================================== ======================================================
class         position                                    requirement
============= =========================================== ======================================================
SYNTAX_RANGE  num_long_term_pics                          NumNegativePics + NumPositivePics + num_long_term_sps
                                                          + num_long_term_pics is at most
                                                          sps_max_dec_pic_buffering_minus1[sps_max_sub_layers_minus1]
SYNTAX_RANGE  the failing bit                             byte_alignment( ) is a 1 bit followed by zero bits
SYNTAX_RANGE  short_term_ref_pic_set_sps_flag             NumPicTotalCurr is 0 in a BLA or CRA picture
                                                          (7.4.7.2), counting the used entries of the
                                                          short-term set, from the SPS or the slice header,
                                                          and of the long-term entries
REF_MISSING   short_term_ref_pic_set_sps_flag             no entry of RefPicSetStCurrBefore,
                                                          RefPicSetStCurrAfter or RefPicSetLtCurr has a
                                                          TemporalId above the current picture's
SLICE_ORDER   slice_pic_order_cnt_lsb                     a RADL or RASL picture has a POC below that of its
                                                          associated IRAP picture, and a trailing picture a POC
                                                          above it
SLICE_ORDER   slice_pic_order_cnt_lsb                     the POC differs from that of every picture of the same
                                                          coded video sequence in the DPB
============= =========================================== ======================================================

The associated IRAP picture is the previous IRAP picture of the stream in decoding order. The RASL pictures of an
IRAP picture with NoRaslOutputFlag equal to 1 (an IDR or BLA picture, or a CRA picture that starts the stream or
follows an end of sequence) are skipped once first_slice_segment_in_pic_flag is read, when no picture of the job
is started, and raise no record. A RASL segment in a job whose picture is started is checked as any later
segment, so it fails with SLICE_ORDER at bit 1 (or as a second picture of the job), and a RASL NAL unit that ends
before bit 16 is TRUNCATED. A stream that starts at a picture that is not IRAP has no associated IRAP picture until its first one. The
DPB of the POC check is the set of pictures held for reference before the current picture's RPS is applied. A
picture concealed whole is left out of it, because its POC is assigned by the decoder. An RPS entry whose
TemporalId is above the current picture's is handled as a missing entry: it is not chosen as the concealment
reference, and it is replaced by that reference.

Slice data. The record gives the slice and the CTU being decoded, and the bit position that the arithmetic
decoder has reached when the failure is found.

============= =========================================== ======================================================
class         position                                    requirement
============= =========================================== ======================================================
SYNTAX_RANGE  after the sign bin                          CuQpDeltaVal is -(26 + QpBdOffsetY / 2) to 25 +
                                                          QpBdOffsetY / 2
SYNTAX_RANGE  after the sign bin                          each MVD component is -2^15 to 2^15 - 1
SYNTAX_RANGE  after the prefix bin                        the Exp-Golomb prefix of cu_qp_delta_abs (EG0) or
                                                          abs_mvd_minus2 (EG1) leaves k at most 16, since a
                                                          longer one gives a value outside the ranges above
SYNTAX_RANGE  at the 18th one                             a coeff_abs_level_remaining prefix has fewer than 18
                                                          ones, because 18 give a level outside the 16-bit range
                                                          whatever cRiceParam and the suffix are
SYNTAX_RANGE  after the level's last bin                  TransCoeffLevel is -32,768 to 32,767 (with a hidden
                                                          sign, the level is checked when its sign is known)
RBSP_LEFTOVER after the next substream's alignment        each substream but the last ends at the escaped byte
                                                          position of its entry point
RBSP_LEFTOVER after end_of_slice_segment_flag             a CTU that ends with end_of_slice_segment_flag 0 has
                                                          read no bit of the next substream (the CTU that ended
                                                          is recorded)
RBSP_LEFTOVER after end_of_slice_segment_flag             after end_of_slice_segment_flag 1 the RBSP holds zero
                                                          bits to the byte boundary and then cabac_zero_words
                                                          (16 zero bits each) to its end
END_OF_SLICE  after the bin                               end_of_subset_one_bit is 1
END_OF_SLICE  after the bin                               the last CTU of the picture has
                                                          end_of_slice_segment_flag 1
============= =========================================== ======================================================

merge_idx, ref_idx_l0, ref_idx_l1 and the other elements with a truncated binarization are bounded by it, so
they need no check.

Some constraints are not checked. The smallest tile column (256 luma samples) and tile row (64) of the Main
profile, the tile and slice-segment counts of Table A.8 and the sub-layer level_idc values leave the stream
decodable when they are broken. The limits that join the VPS with the SPS, other than the VPS's presence, are
not checked either, since an SPS is decoded without its VPS.

Memory
------

The context area, parameter-set records and memory formats of pictures and motion fields are specified in the
two documents below.

.. include:: paramsets.rst

.. include:: memformats.rst

AXI4 master rules
-----------------

The master issues INCR bursts of full 32-byte beats, at most 16 beats, which never cross a 4 KB boundary. Reads
use the IDs below, with a fixed number of reads outstanding per ID class, so a stalled bitstream fetch never
blocks a pixel fetch. A read is issued only when buffer space for all its beats is reserved, so RREADY is high
from the second cycle after reset, as is BREADY. Reads of one ID are expected back in order, and reads of different IDs in
any order. A write address is issued only once all data beats of the burst are buffered. Write data of one
burst is never interleaved with another's.

=========================================== ========= ===== =====================
traffic                                     direction ID    outstanding reads
=========================================== ========= ===== =====================
bitstream data and the look-ahead scan      read      0     8
descriptors and the parameter-set store     read      1     4
collocated motion field                     read      2     4
reference samples (tiled reference copy)    read      8-15  6 per ID, 48 in all
picture samples and tiled reference copy    write     0
motion field                                write     1
parameter-set store                         write     2
=========================================== ========= ===== =====================

AXI orders nothing between IDs or between reads and writes, so every read-after-write through memory waits for
the write response. Parameter-set reads wait for outstanding parameter-set writes, and reads of a picture still
being written wait until that picture's acknowledged rows pass the rows they need.

Each write is checked against the buffers of the job it belongs to: its luma, chroma and motion-field buffers
(base to base + pitch x largest height, or the motion-field size of the largest picture), its reference copy
(ref_base to ref_base + the two plane sizes) and its stream's context area. A beat outside them is sent with WSTRB 0 and raises one BUS record per burst. A SLVERR or DECERR
on a descriptor or parameter-set read ends the job's bitstream there. On bitstream data, reference or motion
field reads the data is used as zeros and the job continues.

A read burst answered with SLVERR or DECERR is recorded by one unit only, the one that knows the job and the
position the error affects:

================================= ======== ===================================================================
reads                             source   record
================================= ======== ===================================================================
descriptors and bitstream data    nv_bsdma one per failing read, at its byte offset in the job (detail 1 or 2)
reference samples                 nv_inter one per picture waiting on the failing tile, at its CTU
parameter-set store, motion field nv_axi   one per failing burst
================================= ======== ===================================================================

Failing writes and dropped write bursts are recorded by nv_axi.

Requests that meet
------------------

============================================================= ============================================
requests                                                      outcome
============================================================= ============================================
AXI4-Lite read and write of one register in the same cycle    the read returns the value before the write
read and write of different registers in one cycle            both are served, order free
JOB_COMMIT into a queue holding 16 jobs                       refused, STATUS[25] and IRQ bit 3 set
JOB_COMMIT in the cycle a job completes                       the commit sees the queue before the completion
COMP_POP or ERR_POP in the cycle a record is pushed           both happen
a finished job and a full completion FIFO                     the job waits; its job limit is stopped
an error record and a full error FIFO                         the record is dropped and counted
W1C of an IRQ_STATUS bit in the cycle it is set again         the bit stays set
push and pop of a full internal FIFO in one cycle             the push waits (a full FIFO takes no push)
two errors in one cycle from different units                  both recorded, in unit order
============================================================= ============================================
