nv_hdr: header parser
---------------------

nv_hdr turns the NAL units of a job into the slice stream. It reads the header ring of nv_bsdma one
syntax element per cycle, parses the NAL unit header, VPS, SPS, PPS and slice segment headers, checks the
range of every field it parses, keeps the parameter sets of every stream in that stream's context area in
memory, and derives the picture order count, the reference picture set, the marking of the decoded
picture buffer and the reference picture lists. For each picture it sends the picture parameters and
scaling lists, for each slice segment the slice parameters, weights and entry points, and then hands the
NAL unit over to nv_cabac at the byte-aligned start of the slice data. The parameter-set records and the
context area are specified in the interface specification, section Parameter-set store.

Structure
~~~~~~~~~

======================= ==========================================================================
module                  function
======================= ==========================================================================
nv_hdr                  connections of the three parts below
nv_hdr_ctl              job control, NAL unit dispatch, per-stream state
nv_hdr_err              error events of nv_hdr_ctl: the registered faults of the field reader and the
                        parsers, the positions of elements and the event record
nv_hdr_parse            the field reader, the parameter-set and slice-header parsers, record
                        memory traffic, the parameter-set SRAM and activation
nv_hdr_pics             the picture sequencer, the DPB, picture numbers, segment addresses, the
                        per-stream state table and the slice stream
nv_hdr_seq              picture sequencer: picture setup, reference lists, segment addresses and
                        slice-stream records of a segment, pic_info, the DPB insertion at the
                        job's end and the table of busy job slots
nv_hdr_bits             field reader: u(n), ue(v), se(v) and skips of up to 32 bits per cycle, and
                        the check of what is left of a NAL unit after its trailing bits. The
                        parameter-set parsers carry its request and answer as the packed types
                        rd_req_t and rd_rsp_t
nv_hdr_act              activation: PPS and SPS record loads and the limits of the pair in use
nv_hdr_seg              own and next segment addresses in tile scan, from the look-ahead
nv_hdr_params           picture, slice and slice-header context fields from the active records
nv_hdr_rps              the RPS of a new picture against the DPB, one entry a cycle
nv_hdr_slice            slice segment header syntax up to the long-term pictures, POC
nv_hdr_slice_tail       the rest of the slice segment header: SAO flags, weights, QP, deblocking, entry
                        points, extension, alignment
nv_hdr_lists            reference counts, list modification, mvd_l1_zero_flag, cabac_init_flag and the
                        collocated picture of the slice segment header
nv_hdr_lt               long-term pictures of the slice segment header
nv_hdr_pwt              pred_weight_table( )
nv_hdr_entry            entry points
nv_hdr_ps               dispatch of a VPS, SPS or PPS to the parsers below, PPS staging, record
                        write
nv_hdr_sps              SPS syntax up to the PCM fields
nv_hdr_sps_tail         SPS short-term RPS sets, long-term table, VUI, extensions, derived sizes
                        and the staging of the main words
nv_hdr_psw              record write in runs of built words
nv_hdr_vps              VPS syntax, checked and dropped
nv_hdr_ptl              profile_tier_level( ), for the VPS and the SPS
nv_hdr_pps              PPS syntax
nv_hdr_vui              vui_parameters( ) syntax, checked and dropped
nv_hdr_hrd              hrd_parameters( ) and sub_layer_hrd_parameters( ), for the VPS and the VUI
nv_hdr_scaling          scaling_list_data( ) and the default lists, in coded form
nv_hdr_strps            st_ref_pic_set( ) syntax and inter-RPS derivation, for the SPS and the slice header
nv_hdr_mem              record writes on the psw port and record loads on the ps port
nv_hdr_state            per-stream state table in SRAM, loaded at a job's start and stored at its end
nv_hdr_dpb              the 16-entry DPB of the current stream, RPS matching, marking, concealment
                        reference, generated pictures, RefPicList0 and RefPicList1
nv_hdr_conv             tile boundaries and raster-to-tile-scan address conversion (shift-and-subtract
                        divider, no divide operator)
nv_hdr_ids              picture numbers: free list, queue of released numbers, damaged flag per number
nv_hdr_idq              queue of picture numbers in a RAM, shown ahead (used twice by nv_hdr_ids)
nv_hdr_out              slice-stream sequencer with its weight and entry-point RAMs and output FIFO
======================= ==========================================================================

Storage is one 320 x 256-bit parameter-set SRAM (active SPS record at words 0 to 127, active PPS record at
128 to 191, the record being built at 192 to 319), the state table of NUM_STREAMS x 18 words of 246 bits, a
32 x 64-bit weight RAM and a 512 x 32-bit entry-point RAM, all through nv_ram_1p, and two 512 x 9-bit
picture-number queues through nv_ram_1r1w.

Ports
~~~~~

===================== ===== ================================================================================
port                  dir   use
===================== ===== ================================================================================
i_job_valid/ready     in    job records in commit order, popped when the previous job has been stored
i_job_start_valid     in    with i_job_start: nv_bsdma takes the next job of that slot (fe_job handshake)
i_kill_valid, i_kill  in    job-limit expiry of a job slot, taken at the next NAL unit boundary
i_hring               in    header ring port
o_hring_ctl           out   advance, handover and done, combinational from the ring window (see below)
i_la_valid/ready      in    look-ahead records, o_la_ready is combinational from the parser state
o_ps_rd_*             out   record loads, read ID 1
o_psw_wr_*            out   record writes, write ID 2
o_slice_valid/ready   out   slice stream, registered (4-entry output FIFO)
o_pic_info_valid      out   registered pulses: one at a picture's start and one before its K_PIC_END, or
                            one for a job without a picture
o_poc_valid, o_poc    out   registered pulse with the job and the picture's POC, in the cycle after the
                            first slice segment header has derived it from slice_pic_order_cnt_lsb
i_job_done_valid      in    completion of a job slot, which ends the in-flight state of its picture
i_job_done_damaged    in    with i_job_done_valid: the completed picture is damaged
i_release             in    a picture number whose cache lines nv_inter has dropped (pic_release_t)
o_err_valid, o_err    out   one registered error event per cycle at most
===================== ===== ================================================================================

The ring control is the one unregistered output. The reader decodes the element at the head of the
window and drives advance in the same cycle, because the ring shows the next window one cycle after an
advance, and a registered advance would halve the parse rate. Its path is window, leading-zero count,
field extraction and advance.

Operation
~~~~~~~~~

Jobs and NAL units
^^^^^^^^^^^^^^^^^^

A job is popped when nv_hdr is idle. Its stream's state (parameter-set valid bits, POC state, active
parameter sets with the main fields of the active SPS, the last decoded picture and the 16 DPB entries)
is loaded from the state table into registers in 19 cycles, or cleared when the job has NEW_SEQUENCE set or the stream has not been seen since
reset. NAL units are then taken from the header ring until the job-end marker. The two header bytes are
read and checked first. Once the stream has received a VPS, a unit whose nuh_layer_id is above the largest
vps_max_layer_id received is SYNTAX_RANGE at bit 7 and dropped. The largest value is kept in the stream's state
and cleared with it. Other units with nuh_layer_id above 0 and reserved or unspecified types are given back
with done, an end of sequence NAL unit makes the next picture start a new coded video sequence, and every
VCL NAL unit pops its look-ahead record. At the job-end marker nv_hdr sends K_PIC_END when a picture was
started, pops the job-end look-ahead record, acknowledges the marker with done and stores the stream's
state.

A kill of the job being parsed marks it killed, and its remaining NAL units are dropped. A kill of any other
slot is kept pending, and the next job that nv_hdr starts in that slot starts killed. The pending kill is
cleared when nv_bsdma takes the slot's next job, because a kill always comes before its job's completion and
so before the slot is reused. A kill seen in the cycle of that take is kept, since it can only be of the
job taken.

Parameter sets
^^^^^^^^^^^^^^

A VPS is checked to its trailing bits, including the layer sets and every hrd_parameters( ) of its timing
information, and sets its valid bit, which a later copy that fails does not clear. When the first segment of
an IRAP picture activates an SPS whose VPS was never received, PARAM_SET is recorded at
slice_pic_parameter_set_id with detail 168, and the picture is decoded as usual. An SPS or PPS is parsed field by field into registers and into the
staging words of the SRAM (RPS sets as they are derived, count and long-term words eight entries at a
time, scaling matrices two words at a time), then written to its slot as runs of words in bursts of up to
16 beats. An element of scaling_list_data( ) is used from a register in the cycle after it is read, so the
lists take two cycles per element. nv_hdr waits for the write responses of the record before it takes the next NAL unit, and sets
the valid bit only when every response was clean. A write to the slot whose record is held in the SRAM
marks the SRAM copy stale.

hrd_parameters( ) is parsed wherever it occurs (each one of the VPS timing information and the one of the
SPS VUI) with the sub_layer_hrd_parameters( ) of every sub-layer, and its fields are range-checked like
any other. From the second CPB of a sub_layer_hrd_parameters( ) on, each bit rate must be above the one
before and each CPB size at most the one before (E.3.3), both for the access unit and the decoding unit
values. Each value is registered and compared with the previous one of its kind in a cycle without a read,
so the check costs a cycle per value and stays off the reader's path. With cprms_present_flag = 0 the flags
of the previous hrd_parameters( ) of the VPS stay in force, as 7.4.3.1 specifies.

rbsp_trailing_bits( ) of a VPS, SPS or PPS must be a 1 bit followed by zero bits to the end of the NAL unit.
A stop bit of 0, a unit that ends where the stop bit should be, and any 1 bit after the stop bit are
RBSP_LEFTOVER at the stop bit, the first bit after the last element parsed. The range extension of an SPS or
PPS is parsed when its flag is set. When vps_extension_flag is 1, or an SPS or PPS extension flag other than
the range extension flag is 1, the rest of the unit after the flags and the range extension is extension
data, which is ignored. Only a 1 bit after them is then required, and its absence is RBSP_LEFTOVER at the
bit after them. A PPS that ends inside its eight extension flags is TRUNCATED there, and one whose other
extension flags are 0 has its trailing bits checked as usual. nv_bsdma never delivers a trailing zero byte,
so a unit that does not end in the byte of the flags has such a bit.

Each read of the field reader is one syntax element, so a SYNTAX_RANGE or TRUNCATED record names the element
that fails or that the unit ends in, never the start of a run. Runs of flags are read one flag a cycle (the
flags of the PPS, the general and sub-layer compatibility and source flags, the sub-layer present flags, the
base-layer and layer-set flags of the VPS, the flags of the VUI and hrd_parameters( ), the weight flags of
pred_weight_table( ) and slice_reserved_flag), and runs of longer elements one element a cycle (the two PCM
sample depths, sar_width and sar_height, the three colour elements, the sub-picture fields, scales and lengths
of hrd_parameters( ), each element of sub_layer_profile( ), reserved_zero_2bits and the extension data bytes
of the slice segment header). The first range extension tool flag that is set is therefore UNSUPPORTED at its
own bit even when the unit ends soon after it. Four fields are kept as one read because each is one element:
vps_reserved_0xffff_16bits, general_reserved_zero_43bits and its sub-layer copy, and the seven extension flags
after sps_range_extension_flag and pps_range_extension_flag, which the interface specification defines as
one element. The 43 reserved bits take two reads, and the second is marked as part of the same element (the
cont bit of the read request), so a unit that ends in either is TRUNCATED at the first reserved bit. The NAL
unit header is read as one 16-bit field, whose checks give their own bits (0, 7 and 13), so a unit of one
byte is TRUNCATED at bit 0.

pps_range_extension( ) must leave every tool off. log2_max_transform_skip_block_size_minus2 (present with
transform_skip_enabled_flag), log2_sao_offset_scale_luma and log2_sao_offset_scale_chroma must be 0, and
cross_component_prediction_enabled_flag and chroma_qp_offset_list_enabled_flag must be 0. Any other value is
UNSUPPORTED at that element, as a range extension tool flag of the SPS is.

The limits of the level that the VPS or SPS declares are checked as the elements arrive, with MaxLumaPs
and the largest side (the integer part of the square root of 8 x MaxLumaPs) of Table A.8 of the standard.
general_level_idc must be a level of that table or 255 (level 8.5 of later editions, which x265 writes for
lossless streams), which is held to the limits of level 6.2. A picture size beyond the build or the job's
buffers is UNSUPPORTED at the same element ahead of the level's limit. The checks of the SPS, each
SYNTAX_RANGE at the element named, are:

=========================================== =========================================================
element                                     requirement
=========================================== =========================================================
general_level_idc                           a level of Table A.8, or 255 (also in the VPS)
sps_temporal_id_nesting_flag                1 when sps_max_sub_layers_minus1 is 0 (and
                                            vps_temporal_id_nesting_flag likewise in the VPS)
pic_width_in_luma_samples                   at most the largest side
pic_height_in_luma_samples                  at most the largest side, and PicSizeInSamplesY at most
                                            MaxLumaPs
conf_win_right_offset                       2 x (conf_win_left_offset + conf_win_right_offset) below
                                            the width
conf_win_bottom_offset                      2 x (conf_win_top_offset + conf_win_bottom_offset) below
                                            the height
sps_max_dec_pic_buffering_minus1[i]         plus 1 at most MaxDpbSize (A.4.2), and not below the
                                            value of sub-layer i - 1 (vps_max_dec_pic_buffering_minus1[i]
                                            likewise in the VPS, without MaxDpbSize)
sps_max_num_reorder_pics[i]                 at most sps_max_dec_pic_buffering_minus1[i], and not
                                            below the value of sub-layer i - 1 (also in the VPS, where
                                            both orders are compared in a cycle without a read)
log2_diff_max_min_luma_coding_block_size    CtbLog2SizeY 4 to 6
log2_min_pcm_luma_coding_block_size_minus3  Log2MinIpcmCbSizeY at least Min(MinCbLog2SizeY, 5)
=========================================== =========================================================

MaxDpbSize is 16 when PicSizeInSamplesY is at most MaxLumaPs / 4, 12 when at most MaxLumaPs / 2, 8 when at
most 3 x MaxLumaPs / 4 and 6 above, the quotients rounded down. The product PicSizeInSamplesY and its
comparisons take two cycles after pic_height_in_luma_samples without a read, and each pair of conformance
window offsets is compared in one such cycle after its second offset, so that none of these joins the
reader's path. The level is decoded from a register in the same way, one cycle after general_level_idc.
The limits of the tile and slice counts of Table A.8 and the minimum tile size of the Main profile are not
checked, and neither are sub_layer_level_idc and the limits that join the VPS with the SPS.

Activation
^^^^^^^^^^

At a picture's first slice segment, after slice_pic_parameter_set_id, the PPS record is loaded into the
SRAM and its first three words into registers, then the record of the SPS it names. Each load is skipped
when the SRAM already holds that record of the same stream and it has not been written since, so a
stream's pictures normally pay no load. Loads wait until every earlier parameter-set write has been
answered. Then the limits of the PPS that depend on its SPS are checked for the pair, because a PPS may
arrive before its SPS or outlive it: init_qp_minus26 against the luma bit depth, diff_cu_qp_delta_depth,
log2_parallel_merge_level, scaling lists without scaling_list_enabled_flag, the number of tile columns
and rows, and the tile geometry itself (every explicit column and row at least one CTB wide). A failure
is reported as PARAM_SET before anything of the picture is sent. The tile boundaries are computed here, by
repeated shift-and-subtract division for uniform spacing.

An SPS may be sent again with the id of the active SPS at any point of a coded video sequence, and it is
written to its slot like any other. The standard allows other content only in the access unit of the IRAP
picture that starts the next sequence, so the SPS that a picture other than IRAP activates must be the active
one. While the SPS record is loaded, a CRC-32 (polynomial 04C11DB7, initial value all ones, MSB first) is
formed over the words that a write covers, and the CRC of each activated SPS is kept in the stream's state.
Each word's update is registered before it is folded into the CRC, which is complete in the cycle in which the
load reports done, so the check adds no cycle to the activation.
At a picture that is not IRAP a record with another id or another CRC fails with PARAM_SET, and so does every
such picture until an IRAP picture activates the new content. The main fields of the active SPS are kept
in the stream's state as well, and a picture concealed whole takes them when the slot no longer holds the
active content, so the concealed picture has the size and format of the sequence it belongs to. The
scaling lists sent with such a picture are those of the slot, which no CTU of a concealed picture uses. Unused entries of the RPS delta and count words
are written as zero, so that a record depends on nothing but the parameter set.

The standard requires the same content of the whole SPS RBSP, VUI and extensions included, although the
record keeps neither. Word 1 of the record therefore holds a CRC-32 of the same form over the values read
from vui_parameters_present_flag to the end of sps_range_extension( ), as 32-bit values in syntax order, one
value for each read (sps_range_extension_flag, the seven flags after it, and each of the nine range extension
flags), and the record CRC covers it. An SPS that differs only in its VUI or in its extension flags is then a change like any other. The data of extensions other than the range extension is
not parsed, so a change there is not seen.

A PPS may also be sent again between the segments of a picture, and it is written to its slot like any
other. The standard allows other content under the id of the picture's PPS only after the picture's last VCL
NAL unit (7.4.3.3 and 7.4.2.4.2), so the record written is compared with the one in use. The same CRC-32 is
formed over the words of the PPS record, once as they are written and once as the record is loaded at
activation, over the words that a write covers in both cases (the first three words, and the 32 scaling
words when the PPS carries scaling lists). When a PPS with the id of the picture's PPS completes after the
picture's first segment was accepted and the two CRCs differ, the picture is marked. The mark lasts to the
end of the picture, even when the PPS is sent once more with its first content.

Every later segment of a marked picture, dependent or not, fails with PARAM_SET at its
slice_pic_parameter_set_id. The checks that come before it in syntax order are made first, so a segment that
names another PPS id is SLICE_ORDER as before. The record is:

=================== ================================================================================
field               value
=================== ================================================================================
class               PARAM_SET
slice address       0, because the element comes before slice_segment_address
CTU address         0, for the same reason
NAL unit offset     the byte offset of the failing segment's NAL unit in the job
bit position        the first bit of slice_pic_parameter_set_id: 17, or 18 in an IRAP picture, where
                    no_output_of_prior_pics_flag comes first
detail              67 (slice segment header, state of slice_pic_parameter_set_id)
=================== ================================================================================

The segment is not sent and its NAL unit is skipped, as after any front-end error, so its CTUs and those of
every later segment of the picture are concealed and the picture completes damaged. The segments sent before
the PPS arrived are decoded with the fields loaded at the first segment, which no later write changes. Each
failing segment gives its own record. A PPS with the same content, a PPS that follows the last segment of the
picture and a PPS with another id raise nothing, and the next picture activates what was written. A PPS that
fails its own checks writes nothing and is not compared. The rule needs the PPS and the segments around it
in one job, as 7.4.2.4.4 places them in one access unit. A host that ends the access unit at the PPS puts
the later segments in a job without a first segment, where they fail as SLICE_ORDER at
first_slice_segment_in_pic_flag instead.

Because the CRC covers the record and not the RBSP, a change is missed with a probability of about 2^-32, and
a PPS that differs only in what the record does not hold counts as the same: data after
pps_extension_present_flag, deblocking_filter_control_present_flag sent as 1 with the values implied by 0,
and scaling lists coded another way with the same result. None of these changes the decoding of a segment.

Slice segment header
^^^^^^^^^^^^^^^^^^^^

Every element of 7.3.6 is read and checked, including dependent slice segments, num_extra_slice_header_bits,
the short-term RPS (explicit, by index into the SPS, or inter-predicted from an SPS set), long-term
pictures from the SPS table or coded in the header with their POC MSB cycles (NumNegativePics,
NumPositivePics, num_long_term_sps and num_long_term_pics together at most
sps_max_dec_pic_buffering_minus1, else SYNTAX_RANGE at num_long_term_pics, and each delta_poc_msb_cycle_lt at
most 2^(32 - log2_max_pic_order_cnt_lsb_minus4 - 4), compared in the cycle after it without a read), list
modification,
pred_weight_table( ), entry points and the header extension, which is skipped. In byte_alignment( ) a
cleared alignment_bit_equal_to_one or a set alignment zero bit is SYNTAX_RANGE at that bit. The zero bits are
read one a cycle for that reason, which costs up to seven cycles a segment. A dependent segment keeps
the parameters of the last independent segment of its picture. A segment that is refused, for a fault of its
header, as a repeated first segment or for SLICE_ORDER, invalidates those parameters. Every dependent segment
after it is then dropped without a record, so its CTUs are concealed, until an independent segment is
accepted.

The values that 7.4.7.1 requires to be equal in every segment of a picture are kept from the picture's first
segment and compared in each later one. Every fault below is SLICE_ORDER, and the segment is not sent:

=========================================== ================================================= ==============
compared                                    in                                                recorded at
=========================================== ================================================= ==============
nal_unit_type                               every later segment, dependent ones included      bit 1
TemporalId                                  every later segment, dependent ones included      bit 13
no_output_of_prior_pics_flag                independent segments, once dependent_slice_       bit 17
                                            segment_flag is read
slice_pic_parameter_set_id                  every later segment                               the element
slice_pic_order_cnt_lsb                     independent segments                              the element
pic_output_flag                             independent segments                              the element
short_term_ref_pic_set_sps_flag to the      independent segments                              short_term_ref
last long-term entry                                                                          _pic_set_sps
                                                                                              _flag
slice_temporal_mvp_enabled_flag             independent segments                              the element
the collocated picture                      P and B segments with TMVP                        collocated_ref
                                                                                              _idx
=========================================== ================================================= ==============

The RPS and long-term elements are compared as a CRC-32 of the same form as the record CRC, over the value of
every element read from short_term_ref_pic_set_sps_flag to the end of the long-term entries. Each value is
registered before it is folded, and one state after the long-term entries waits for the last fold, which adds
one or two cycles to an independent segment. A change is missed with a probability of about 2^-32. A
segment whose no_output_of_prior_pics_flag differs and whose slice_pic_parameter_set_id also fails is recorded
at slice_pic_parameter_set_id, because independence is known only after it.

The collocated picture is compared as the DPB entry (or grey) that the reference list entry named by
collocated_from_l0_flag and collocated_ref_idx holds, after the lists are built, against that of the first P
or B segment of the picture with slice_temporal_mvp_enabled_flag 1. nv_hdr_seq takes the entry in the cycle
that starts the segment address conversion and compares it when the conversion is done, after the address
order check. The record is at collocated_ref_idx, or where it would begin when it is inferred, with detail 97
(the slice state of collocated_ref_idx). Two entries that name different missing pictures are both replaced
by the concealment reference and compare equal. PicOrderCntVal follows 8.3.1, with
NoRaslOutputFlag set for IDR and BLA pictures and for a CRA picture that starts the stream or follows an
end of sequence. RASL pictures of a CRA picture with NoRaslOutputFlag = 1 are skipped (pic_info status
SKIPPED). The first segment of a picture other than an IRAP picture with NoRaslOutputFlag = 1 fails with
SLICE_ORDER at slice_pic_order_cnt_lsb when its POC equals that of a DPB picture that was not concealed
whole, and so does a RADL or RASL picture whose POC is not below, or a trailing picture whose POC is not above,
that of the stream's last IRAP picture. The POC of that IRAP picture is kept in the stream's state, and a
stream that has had no IRAP picture since it was cleared is not checked. The DPB compares the POC with its
16 entries and registers the answer, the order against the IRAP picture is registered in the same way, and
the parser reads both two cycles after the POC is formed, before short_term_ref_pic_set_sps_flag.

Picture setup
^^^^^^^^^^^^^

After the first segment's header, the RPS is matched against the DPB one entry per cycle, long-term entries
first so that their pictures are marked long-term before the short-term entries are looked up, as 8.3.2
orders it. Each match compares the entry with all 16 DPB entries at once. A picture of another size
counts as missing, and so does a picture of RefPicSetStCurrBefore, StCurrAfter or LtCurr whose TemporalId
is above the current picture's (REF_MISSING, the entry replaced like any missing one). Each DPB entry keeps
its picture's TemporalId and whether it was concealed whole for these checks. Pictures in no RPS list are then marked unused and the concealment reference is chosen
(the RPS picture present with the nearest POC, the earlier on a tie, among those of no higher
TemporalId). When there is none, each current RPS entry whose POC no DPB picture holds gets the picture that
8.3.3.2 generates, in the lowest free DPB entry, one entry a cycle. The generated picture has the POC of its RPS
entry (as the slice header gives it, so only the LSBs for a long-term entry without
delta_poc_msb_present_flag), is long-term when the entry is of RefPicSetLtCurr, damaged and of TemporalId 0,
and has the current picture's size but no picture number. The lowest free DPB entry is then taken for the new
picture. pic_info is sent, then the K_PIC beats and the scaling lists. The new picture enters the DPB at the end
of the job.

For every P or B segment RefPicList0 and RefPicList1 are built as 8.3.4 specifies, one index per cycle.
An entry that names a missing picture is replaced by the concealment reference, or by the picture generated
for it when there is none. A generated picture is named by a grey entry with its own DPB slot, in the picture
that made it and in every later picture whose RPS finds it. Its entry of pic_param_t.refs is not valid, since
it has no samples or motion in memory, but carries its POC and marking, which nv_mvd takes for the distances of
the grey entry. nv_inter gives mid-grey for a grey entry, nv_mvd takes no temporal candidate from a grey
collocated picture, and a generated concealment reference sets conceal_grey. A generated picture leaves the DPB
when an RPS leaves it out, as any picture does, but it is in no release mask and releases no picture number, and
the POC check of the slice header leaves it out. An entry whose picture is held but has another size or a higher
TemporalId gets no generated picture: with no concealment reference its grey entry names the slot of the held
picture, which the RPS keeps. The own segment address and the next segment's address are converted to tile
scan, then the slice parameters, weights and entry points are sent and the NAL unit is handed over.

Every RPS entry holds at most one DPB entry, its own picture or the generated one. An RPS holds at most
sps_max_dec_pic_buffering_minus1 entries, 15 at most, so a DPB entry is always left for the new picture, except
when inter RPS prediction derives 16 short-term entries in an SPS without long-term pictures, which only a
damaged stream gives. A picture concealed whole marks nothing, so it can find all 16 entries held. A new picture
that finds no free entry, concealed whole or decoded, is not stored: the DPB is unchanged, pic_info has
not_stored set and dpb_slot and release_mask 0, and its number goes back at the end of its job. A generated
picture is made only while a second entry is free, so that the last free entry stays with the new picture.

These steps are run by nv_hdr_seq, a second state machine beside the one of nv_hdr_ctl. nv_hdr_ctl
starts it with one of three pulses and waits in a single state for its done:

============== ================================================ ======================================
start          issued                                           steps
============== ================================================ ======================================
i_segment      when a slice segment header has been parsed      picture setup at a first segment,
                                                                lists, addresses, slice records
i_conceal      when the activation of a concealed picture ends  picture setup, K_PIC_END
i_end          at the job-end marker after a started picture    K_PIC_END
============== ================================================ ======================================

The pulse is given in the cycle in which nv_hdr_ctl leaves its state, and done is combinational from the
last step of nv_hdr_seq, so the handshake adds no cycle. nv_hdr_seq reports a missing reference and a
segment out of order to nv_hdr_ctl, which records the error event, and hands back the stream fields that
a started picture changes (prev_tid0_poc, rasl_skip, first_pic and the last decoded picture).

Next segment's address
^^^^^^^^^^^^^^^^^^^^^^

The look-ahead record after the current one belongs to the job's next VCL NAL unit or is the job-end
record. end_addr_ts is PicSizeInCtbsY when it is the job-end record, a slice NAL unit with
first_slice_segment_in_pic_flag = 1, a reserved VCL type, a PPS id code longer than 11 bits, or an address
at or beyond PicSizeInCtbsY, or when its tile-scan address is not after the current segment's. Otherwise
it is the tile-scan address of its slice_segment_address, read with the current PPS and SPS.

Slice stream format
~~~~~~~~~~~~~~~~~~~

nv_hdr sends, per picture, PIC_PARAM_BEATS K_PIC beats (index = beat), 125 AUX_SCALING beats when
scaling_list_enabled_flag is 1, and per segment SLICE_PARAM_BEATS K_SLICE beats, the AUX_WEIGHT beats and
the AUX_ENTRY beats, then K_PIC_END. It decides these details of the records:

==================================== ==================================================================
item                                 value
==================================== ==================================================================
beat.aux of K_PIC and K_SLICE beats  0
AUX_WEIGHT beats                     weights_present and a P or B slice: list 0 entries 0 to
                                     num_ref_idx_l0 - 1, then for B list 1 entries (index 16 + i)
weight_t offsets                     as coded (8-bit units); weights include 1 << denominator
AUX_ENTRY beat index                 entry number modulo 256
slice_qp                             SliceQpY in two's complement (negative for high bit depths)
pic_param_t.refs                     the DPB after this picture's marking; the picture's own entry and
                                     generated pictures are not valid in it
refs.in_flight                       set while the job that wrote the picture has not completed
refs.ref_luma_base, ref_chroma_base  the picture's tiled reference copy: ref_base and ref_base +
                                     ref_luma_size of its job
release_valid, release_id            up to 16 released picture numbers, packed from entry 0
conf_* of pic_info                   in luma samples
pic_param_t tile fields              num_tile_cols and rows are 1 and the starts 0 without tiles
slice_param_t.nal_offset, addr_bit   the segment's NAL unit offset and the first bit of its
                                     slice_segment_address (addr_bit 0 in a picture's first segment)
slice_param_t.follows_refused        a segment was refused after the segment sent before this one
==================================== ==================================================================

The output FIFO holds 4 beats so that the sequencer can keep one beat in flight from a RAM read (scaling
lists, weights, entry points) while the consumer stalls. The sequencer starts a read only when two
entries are free.

Per-stream state and in-flight pictures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The state table keeps, per stream, the VPS, SPS and PPS valid bits, the POC of the previous TemporalId 0
picture, the POC of the last IRAP picture, the first-picture and RASL-skip flags, the active SPS and PPS ids, the CRC of the active SPS
record and its main fields (word 0 of the record), the last decoded DPB entry and the 16 DPB entries (valid, long-term, damaged, job slot, picture number, POC, pitch, the two planes of the
tiled reference copy, the motion-field base, width, height, TemporalId, whether it was concealed whole and whether
it was generated). A generated picture writes only the fields it has, so the picture number of a released
entry stays in place until the release queue has read it. Whether a DPB picture is still being
written is not stored. Per job slot a busy bit and the picture number of the slot's picture are kept, and
ref_pic_t.in_flight is set when a DPB entry's job slot is busy with exactly that picture number. A
completed job therefore never leaves a stale in-flight flag in another stream's stored DPB, and a reused
slot never makes an old reference wait.

Picture numbers
~~~~~~~~~~~~~~~

Every picture takes a picture number (pic_id_t) at its start, after the DPB marking. Free numbers are kept
in a queue that is filled with 0 to PIC_IDS - 1 in the PIC_IDS cycles after reset, so taking one needs no
search. PIC_IDS is a parameter of nv_hdr, 512 by default, which the testbench lowers to reach reuse in
short runs. A
number is released when its picture leaves the last DPB that holds it: the RPS marking, an IRAP picture
with NoRaslOutputFlag = 1, a job with NEW_SEQUENCE (the stream's stored entries are loaded and dropped),
and a started picture that gets no DPB entry (full DPB) at the end of its job. Released numbers wait in a
second queue. Each picture start moves up to 16 of them, the current picture's own releases included,
into release_valid and release_id of its K_PIC record, whatever the stream. The others wait for the next
picture start.

A released number goes back to the free queue only when nv_inter returns it on i_release, after it has
dropped every cached line tagged with that number. No line tagged with a number can therefore be hit by
the picture that takes the number next. The record that carries a release reaches nv_inter in order
behind every picture that still referenced the released picture, so those pictures are served before
their lines are dropped. A number is also not handed out while a job slot that is still busy holds it,
so no two pictures in a DPB or in flight share a number. When the free queue is empty the picture start
waits. Numbers held by DPBs and jobs in flight stay below 16 x NUM_STREAMS + 16, and released numbers come
back as nv_inter processes records already sent, so the wait ends.

Damage
~~~~~~

A DPB entry is damaged when its picture was concealed as a whole picture or generated, has a damaged or missing picture
in RefPicList0 or RefPicList1 of one of its accepted segments, or completed with the damaged flag of its
completion record. A fault found by nv_hdr damages a picture only through the CTUs that it leaves to
concealment, which the completion reports, so a skipped duplicate slice segment damages nothing. The last is known only at completion: i_job_done_damaged marks the
picture that the job wrote, by its picture number, in the current DPB and in a 512-bit flag vector that is
applied to entries loaded from the state table of any stream. The vector bit is cleared when the number
is taken again.

While the lists of a P or B segment are built, nv_hdr_dpb sets a bit for each DPB entry that an active list
entry names, and notes an entry that stands in for a missing picture. When nv_hdr_seq accepts the segment
(after the address order and collocated picture checks), it adds the damaged flags of those entries to
pic_info.uses_damaged_ref, and the job slot of each of them still being written to pic_info.ref_jobs. A
refused segment adds nothing, and a dependent segment has the lists of its independent segment. The RPS
entries that no list of the picture uses (those of RefPicSetStFoll and LtFoll, those beyond
num_ref_idx_active, every entry of a picture of I slices) damage nothing.

The lists of later segments are known only after pic_info has been sent at the picture's start, so
nv_hdr_seq sends pic_info again, with the same fields and the damage of every segment, in the cycle after
it starts K_PIC_END. nv_ctl keeps the last pic_info of a slot, and the back end cannot complete the picture
before K_PIC_END, so the completion record always takes the second one. A reference whose job is still
running cannot yet show its damage, and nv_ctl adds the completion damage of the slots in ref_jobs to the
picture's completion record. The damaged flag therefore spreads to every picture that predicts from a
damaged picture, directly or through its collocated motion field (always a list entry), until an IRAP
picture, which uses no reference.

Deadlock
~~~~~~~~

nv_hdr joins the header ring and the look-ahead. It waits for the look-ahead record of a NAL unit only when
the ring already shows that unit, and for the following record while it holds the current segment. Both
exist once nv_bsdma's scanner has passed the start of the next VCL NAL unit or the job's end, which
nv_bsdma must reach without nv_hdr taking more of the header ring and without the data ring draining. The
slice stream only waits for the consumer. Parameter-set reads wait only for write responses.

Errors
~~~~~~

The error event carries the job, the slice address, the segment address, the NAL unit's offset and the
RBSP bit position of the element (the position after it when the element was read in an earlier cycle). No
event is raised for a killed job, because its data ends wherever nv_bsdma's fetch stood and a header cut there
is not a bitstream error. A
REF_MISSING event gives the position of short_term_ref_pic_set_sps_flag in the picture's first segment, and so
does the SYNTAX_RANGE event of a BLA or CRA picture with a current reference. nv_hdr_seq raises that event with
detail 80 (the slice state of the flag) in the cycle in which it takes the picture's first segment, ahead of the
picture's REF_MISSING events, and goes on with the picture.
The detail numbers the parser state that found the fault, which names the syntax element together with
the NAL unit type at that offset. nv_hdr_sps and nv_hdr_sps_tail number their states within the codes of
nv_hdr_ps, and nv_hdr_slice_tail and nv_hdr_lists within those of nv_hdr_slice:

=================================== ========================================================
detail                              parser
=================================== ========================================================
1 to 6                              st_ref_pic_set( ): 1 delta_idx_minus1, 2 abs_delta_rps_minus1,
                                    3 derived set above 16 entries, 4 num_negative_pics,
                                    5 num_positive_pics, 6 a delta POC
nv_hdr_ps state                     SPS fields
64 plus the nv_hdr_vps state        VPS fields
64 plus the nv_hdr_pps state        PPS fields
112 plus the nv_hdr_ptl state       profile_tier_level( )
128 plus the nv_hdr_scaling state   scaling_list_data( )
160 plus the nv_hdr_act state       activation checks
192 plus the nv_hdr_vui state       vui_parameters( )
224 plus the nv_hdr_hrd state       hrd_parameters( )
64 plus the nv_hdr_slice state      slice segment header fields
32 plus the nv_hdr_lt state         long-term pictures
48 plus the nv_hdr_pwt state        pred_weight_table( )
60 plus the nv_hdr_entry state      entry points
nv_hdr state                        NAL unit header
22                                  segment address in tile scan not after the previous one
low byte of the missing POC         REF_MISSING
=================================== ========================================================

A fault ends the NAL unit: a failed slice segment is not sent, and a failed parameter set writes
nothing. The events of nv_hdr_seq at picture setup (REF_MISSING and the current reference of a BLA or CRA
picture) are the exception, since they only record.

A fault found by a parser, a unit that ends inside an element, an Exp-Golomb code over 32 bits and the skip,
drop and activation requests of the slice parser are registered at the inputs of nv_hdr_ctl and acted on in
the next cycle, so that its state does not wait for the field reader. The parser that found the fault has
stopped by then, and nv_hdr_ps keeps its state until the abort that follows. The record takes the bit
position and the addresses registered in the cycle of the fault. The NAL unit header is decoded from a
register in the cycle after it is read. Each of these costs one cycle per NAL unit or per fault. An
Exp-Golomb code with more than 15 leading zeros is read in two cycles, its prefix and then its suffix, and
nv_hdr_err keeps the position of the prefix for a fault of the suffix cycle, so such a code is recorded at its
first bit like any other.

============= ==========================================================================================
class         raised when
============= ==========================================================================================
SYNTAX_RANGE  a field is outside its range in the NAL unit header (forbidden_zero_bit, nuh_layer_id above
              every vps_max_layer_id received, TemporalId and the TemporalId of the unit's type), VPS, SPS, VUI, hrd_parameters( ), PPS, scaling_list_data( ),
              st_ref_pic_set( ) or slice segment header, a limit of the declared level or a cross-field limit
              of the SPS fails, byte_alignment( ) of a slice segment header is broken, a derived value
              (SliceQpY, a POC delta, a weight) is outside its
              range, a P or B slice has no current reference or a BLA or CRA picture has one
              (NumPicTotalCurr not 0), or an Exp-Golomb code exceeds 32 bits
TRUNCATED     the NAL unit ends inside an element
RBSP_LEFTOVER rbsp_trailing_bits( ) of a VPS, SPS or PPS is missing or not a 1 bit and zero bits, or a unit
              has no 1 bit after the flag that begins its extension data
PARAM_SET     a first slice segment names a PPS that was not received, its PPS names an SPS that was not
              received, an IRAP picture's SPS names a VPS never received (recorded only), the SPS id or content changes at a picture that is not IRAP, an SPS-dependent PPS
              limit fails, or a segment follows a PPS that changed the content of its picture's PPS
SLICE_ORDER   a segment with first_slice_segment_in_pic_flag = 1 follows a started picture, a later
              segment comes first, a segment's address in tile scan is not after the previous segment's
              (a repeated segment among them), a segment's PPS id or POC LSB differs from its picture's,
              another value that 7.4.7.1 keeps constant in a picture differs from its first segment's, or
              a picture's POC equals that of a DPB picture of its coded video sequence
REF_MISSING   an entry of RefPicSetStCurrBefore, StCurrAfter or LtCurr is not in the DPB, has another size
              or a higher TemporalId
UNSUPPORTED   the profile is not Main, Main 10 or a format range extensions profile without range
              extension tools, chroma_format_idc is not 1, a bit depth exceeds MAX_BIT_DEPTH, the
              picture exceeds MAX_PIC_WIDTH, MAX_PIC_HEIGHT or the job's buffers, a row exceeds the job's
              pitch, the picture is more than 511 CTBs wide or 255 high, a slice segment has more than
              511 entry points, or pps_range_extension( ) turns a tool on
============= ==========================================================================================

An SPS that exceeds the job's buffers or the build is refused on arrival and never written. Because an
SPS can be used by a later job with smaller buffers, the picture size is checked again at activation.
A row of the picture takes pic_width_in_luma_samples bytes, or twice that when either bit depth is above 8,
and must fit the job's pitch. The row is checked on arrival at bit_depth_chroma_minus8, where both depths
are known, ahead of that element's own checks, and again at activation. Both are UNSUPPORTED, the second at
slice_pic_parameter_set_id like the size check. The comparisons with the pitch are registered from the width
and the pitch before the depths are read, so they add nothing behind the field reader.

A NAL unit header with forbidden_zero_bit set or nuh_temporal_id_plus1 equal to 0 fails with SYNTAX_RANGE at
that element (bit 0 or bit 13). With nuh_layer_id 0, an IRAP picture (nal_unit_type 16 to 23), a VPS or an SPS
with a TemporalId other than 0, and a TSA or STSA picture (nal_unit_type 2 to 5) with TemporalId 0, fail in the
same way at bit 13. The unit is dropped and does not count as slice data of its job.

A picture whose only slice header is damaged
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

When a job held VCL NAL units but no slice segment header of it was accepted, and the stream has an
active SPS and PPS that are still valid, nv_hdr conceals the whole picture. It activates the stream's
active PPS and SPS, takes the most recent decoded picture of the stream as the concealment reference
(grey when it has left the DPB or has another size), gives the picture the POC of that picture plus one
(the previous TemporalId 0 POC plus one when there is none), keeps every DPB picture, takes a free DPB
entry for the picture as a short-term reference and sends pic_info with status DECODED,
pic_output_flag 1 and uses_damaged_ref 1. The slice stream carries the picture parameters and scaling
lists and then K_PIC_END with no segment, so nv_ctu conceals every CTU. The POC state is not updated. A
RASL picture that was skipped, a killed job and a job without an active SPS end with NO_PICTURE instead,
and a failure of the concealment's own activation is not reported again.

Status
~~~~~~

Built: every module above, with the behaviour this document describes. The unit is clean under the
lint and slang front ends and passes the synthesis front-end check.

Tested (make test-hdr, 122 tests, all passing): the testbench plays Annex B files through its own
emulation-prevention removal and ring model (data arriving a few bytes per cycle), feeds look-ahead
records with random gaps, models the parameter-set memory with 4 to 40 cycles of latency and random
backpressure, and checks every picture parameter, tile boundary, scaling-list byte, slice parameter,
reference list (as POCs), weight, entry point and the handover position against values derived from
ffmpeg's trace_headers output by dv/hdr/trace_expect.py, which implements the derivations of the standard
on its own. The NAL unit offset of each slice record must be that of the NAL unit handed over after it, and
its addr_bit the bit after slice_pic_parameter_set_id (one later when the PPS enables dependent segments),
which the testbench reads from the RBSP. It checks that every parameter-set write stays inside one slot and that no read is issued
while a write is unanswered. It stands for nv_inter in returning released picture numbers after a random
delay, and checks in every picture record that the picture's number is held by no other picture, that
every DPB entry carries the number and the tiled reference-copy planes of the picture it names, and that
every released number was held and is in no DPB entry. It stands for nv_ctl in reporting completions,
with the damaged flag of a completion built from the picture's own damage, uses_damaged_ref and the
completions of the slots in ref_jobs, taken from the last pic_info of the slot. It checks that a decoded
picture sends its second pic_info before K_PIC_END, with the POC of the first. Where the test asks for it,
the completion flag is compared with the damage that the RPS entries used by the reference lists of each
picture imply (from trace_expect.py), and the damaged flag of every DPB entry with the completions seen so
far. Two assertions bound into the unit from dv/hdr/hdr_fault_check.sv check that a registered fault of the
field reader or a parser always finds nv_hdr_ctl in a state that acts on it, and that no parameter-set
parser raises done and a fault in the same cycle. The suite runs:

- every encoder clip of dv/tests/cases, and the writer streams writer_poc_wrap and writer_poc_prev_tid0;
- directed streams from dv/hdr/gen_streams.py: an SPS at the largest short-term RPS, long-term and
  scaling-list sizes, used with inter-RPS prediction, list modification and long-term references; a PPS
  with scaling lists written to the slot next to the PPS in use, with that PPS reloaded and decoding
  afterwards; an SPS larger than the job's buffers, refused with no write; a PPS whose tile columns
  outlive their SPS (PARAM_SET, the IDR picture concealed from the SPS still active); a lost slice header concealed as a whole picture; a lost reference
  picture replaced by the concealment reference (REF_MISSING); a duplicated first slice in its job
  (SLICE_ORDER); b8_slices with a later slice segment repeated in its job (SLICE_ORDER, the copy skipped);
  a P picture whose first slice names a PPS never received (PARAM_SET at bit 17, then SLICE_ORDER for its
  second slice at bit 16); the bit of the REF_MISSING event of the lost reference;
  p10_weighted with its second slice cut 4 bytes into its NAL unit, inside the slice's st_ref_pic_set( )
  (one TRUNCATED record, the picture concealed and the following pictures decoded); tiled pictures with several slices and dependent segments; VPSs with timing information
  and two hrd_parameters( ) over two sub-layers, one followed by a byte after its trailing bits
  (RBSP_LEFTOVER); SPSs whose VUI carries hrd_parameters( ), with a field out of range after it, a
  cpb_cnt_minus1 out of range (SYNTAX_RANGE) and a byte after the trailing bits; a picture of 4096 x 32
  samples in 16 x 16 CTBs (256 CTB columns) with three tile columns and slices beyond column 255;
- picture numbers reused after their release with 20 and 24 numbers in place of 512 (PIC_IDS), two
  streams, a clip played six times with NEW_SEQUENCE, and acknowledgements up to 900 cycles late;
- the active SPS sent again: with another picture size before a P picture (PARAM_SET, the picture
  concealed at the size of the active SPS, the next IDR picture decoded with the new content), with another
  vui_time_scale only (the same), with the same content, VUI and hrd_parameters( ) included (no record),
  and with other content and another POC LSB length in the access unit of an IDR picture;
- the PPS of a picture sent again between its segments: with another init_qp after the first of three
  segments of a P picture (PARAM_SET at bit 17, slice 0, CTU 0 and the failing segment's NAL unit offset,
  SLICE_ORDER at the same element for the third segment, which names another PPS, and the next picture
  decoded with the new content), with scaling lists after the first of three segments of an IDR
  picture and then with its first content (PARAM_SET at bit 18 for each of the two later segments, the
  last one dependent), with the same content and its scaling lists inside an IDR and a P picture (no
  record), and with other content after the last segment of a picture and at the start of the next access
  unit (no record, and each later picture decoded with the content sent before it);
- a P slice NAL unit with nuh_temporal_id_plus1 = 0 (SYNTAX_RANGE at bit 13, the picture not decoded);
- the constraints of the standard, each in a test that fails without its check: a VPS and an SPS with
  TemporalId 1, a TSA_N picture with TemporalId 0 and an IDR picture with TemporalId 1 (temporal_id_rules);
  a cleared alignment bit and a set alignment zero bit (slice_alignment); a PPS with a byte after its
  trailing bits, with a stop bit of 0, and ending where its stop bit should be, a VPS and an SPS with no 1
  bit after their extension flags, and a PPS that ends inside its extension flags (TRUNCATED), next to the
  three with extension data that pass (trailing_bits); later segments that differ from the first in no_output_of_prior_pics_flag,
  nal_unit_type, TemporalId, the RPS coding, pic_output_flag and slice_temporal_mvp_enabled_flag
  (picture_constants); a second P segment with TMVP that names another collocated picture
  (collocated_picture); a trailing picture of POC 5 and a RADL picture of POC 9 after a CRA picture of POC 8
  (leading_trailing_poc, both concealed whole); an RPS of two short-term and one long-term picture with
  sps_max_dec_pic_buffering_minus1 2 (rps_size, concealed whole); an undefined general_level_idc in a VPS and an SPS, a width, a picture size and a DPB
  size above level 1's, conformance windows as wide and as high as the picture, CtbSizeY 8 and cleared
  nesting flags, next to two SPSs at level 1's limits that pass (level_limits); a POC repeated while its
  picture is in the DPB (poc_in_dpb, the picture concealed whole); and a reference of TemporalId 1 in
  RefPicSetStCurrBefore of a picture of TemporalId 0 (reference_temporal_id, REF_MISSING and the entry
  replaced by the POC 0 picture);
- dependent segments after a repeated first segment and after a segment that names another PPS, dropped
  until the next accepted independent segment (dependent_after_refused), and a stream whose first slice
  header fails after activation, concealed mid-grey with POC 1 (first_header_fails);
- PPSs with a range extension: three with every tool off, one of them with extension data after it and one
  with transform skip, that raise nothing, each of the five tools turned on (UNSUPPORTED at its element) and
  a cleared stop bit after the range extension (RBSP_LEFTOVER) (pps_range_extension);
- a 10-bit SPS whose rows do not fit the job's pitch, refused at bit_depth_chroma_minus8 and not written,
  and a written one whose picture is refused at activation in a later job with a shorter pitch (sps_pitch);
- PPSs that end inside the run of flags after seq_parameter_set_id and inside the one after
  pps_cr_qp_offset, each TRUNCATED at the first flag missing (pps_truncated_flags);
- a unit with nuh_layer_id 1 before the first VPS, after a VPS with vps_max_layer_id 0 (SYNTAX_RANGE at bit 7)
  and after one with vps_max_layer_id 1 (layer_id);
- an IDR picture whose SPS names a VPS never received (PARAM_SET at slice_pic_parameter_set_id, the picture
  decoded), and one after the VPS has come (vps_missing);
- SPSs that end where the source flags of profile_tier_level( ) begin, in either read of
  general_reserved_zero_43bits and where general_level_idc begins (ptl_truncated);
- SPSs with a range extension: one that ends after its first tool flag, which is set (UNSUPPORTED), one that
  ends inside the seven flags after sps_range_extension_flag (TRUNCATED at that element) and a whole one whose
  third tool flag is set (UNSUPPORTED at that flag) (sps_range_flags);
- Exp-Golomb elements whose range the standard bounds: delta_poc_msb_cycle_lt of 2^30 and 2^24 + 1 with
  log2_max_pic_order_cnt_lsb_minus4 4 (SYNTAX_RANGE at its first bit, each a code of two reads, the pictures
  concealed whole) and of 2^24 (decoded), VPSs whose DPB size or reorder count falls from sub-layer 0 to 1,
  VUIs with log2_max_mv_length_horizontal 16 (accepted) and log2_max_mv_length_vertical 16, a VPS whose
  second CPB has a bit rate no higher than the first's and a VUI whose second CPB is larger than the first
  (element_ranges);
- runs of elements once read as one field: an SPS whose pcm_sample_bit_depth_chroma_minus1 is above the
  chroma bit depth (SYNTAX_RANGE at that element) and one that ends inside it, and copies of a VPS with two
  hrd_parameters( ) and of an SPS with a VUI cut at a byte boundary inside the compatibility flags, the HRD
  present flags, sub-picture fields, scales and lengths, and sar_width with sar_height (element_runs); P
  pictures whose slice segment header ends inside slice_reserved_flag, the weight flags of
  pred_weight_table( ) and the extension data bytes (slice_runs, each picture concealed whole). Each
  TRUNCATED record names the element that the unit ends in;
- BLA and CRA pictures of POC 8 between P pictures of POC 4 and 12, 16x16 with MaxPicOrderCntLsb 16, whose RPS
  marks an entry as used: a CRA picture's set from the slice header (cra_used_slice_rps), with two used entries
  (cra_used_two_entries), or from the SPS (cra_used_sps_rps) and its long-term entry from the slice header
  (cra_used_long_term) or an SPS candidate (cra_used_long_term_sps), each SYNTAX_RANGE with detail 80 at
  short_term_ref_pic_set_sps_flag and nothing else, the same for a CRA picture of two slices in 32x16 pictures,
  recorded once at its first slice (cra_used_two_slices), and BLA_W_LP, BLA_W_RADL and BLA_N_LP pictures
  (bla_used, bla_w_radl_used, bla_n_lp_used) and a CRA picture that starts the stream (cra_first_used), each
  SYNTAX_RANGE then REF_MISSING with detail 4 at that bit. Each picture is decoded and POC 12 refers to it. A CRA
  picture whose entries are all not used (cra_none_used) and an IDR picture in the same place (idr_mid_stream)
  give no record;
- a P picture that starts the stream with both pictures of its RPS lost: two REF_MISSING records and two grey
  list entries whose slots carry POC 2 and POC 1, short-term (grey_entries);
- a stream that starts at a P picture of POC 2 whose RPS names the lost POC 1, then POC 3 naming POC 2 and 1,
  POC 4 naming POC 3 and POC 5 naming POC 4 and 1: one REF_MISSING record for POC 2 and none for POC 3, whose
  entry for POC 1 is grey with POC 1 and whose completion is damaged, then REF_MISSING again for POC 5, whose
  entry takes POC 4 (generated_kept);
- 16 pictures of 48 x 16 samples held in the DPB, then POC 16 with its first segment lost (SLICE_ORDER, concealed
  whole): not stored, slot and release mask 0, and POC 18, which keeps POC 0 and 2 to 15, takes the slot of POC 1
  (full_dpb_conceal), and the same 16 pictures followed by POC 16 whose short-term RPS, derived by inter RPS
  prediction, keeps all 16: decoded but not stored (full_dpb_decoded);
- in every test, the DPB slots as a host sees them from pic_info: a picture takes no slot that a held picture
  owns, a release mask names only held slots, and not_stored is set exactly where the test expects it;
- damage marking: a picture reported damaged at completion whose successors start after that
  completion (DPB flag), or before it (ref_jobs), and a hierarchical-B clip with two damaged pictures;
- a slow consumer, two runs from a random start state, a reset in mid-traffic and one while the first
  parameter-set write is unanswered, a kill before the job starts, two interleaved streams (three
  clips), and the small build, which decodes 8-bit streams and refuses 10-bit ones;
- a job killed after nv_hdr has finished it, while the next job is parsed, and the next job of its slot,
  which must decode as if there had been no kill (kill_after_finish), and the last job killed inside its first
  slice segment header with its data cut three cycles later, which must raise no error event and end with
  NO_PICTURE (kill_in_header). The testbench stands for nv_bsdma in taking each job as soon as the job
  before it has started;
- the POC output in missing_ref, segments, clip_b8_slices, kill_after_finish and the two writer streams: one
  pulse per job, with the job slot and POC of the picture line of the stream, and none later than the
  REF_MISSING event of the same header.

At top level, make test-top was run in full on the design before generated pictures were kept in the DPB: 48 of
its 50 cases pass, every decode case among them, so no new check flags a clean clip or a writer stream there.
class_unsupported and err_fifo_damage fail on the same damaged stream (writer_deblock_sao_xor37-02), whose
damage also clears general_level_idc. nv_hdr records SYNTAX_RANGE at general_level_idc (bit 112 of the SPS)
ahead of the UNSUPPORTED at bit 123 that this branch's copy of the reference model expects, since that copy has
no level check. The reference model that follows the present interface specification gives the design's record
for that stream. make test-top-full was not run. On the design with generated pictures and the not-stored rule
only ten cases were run, one at a time, and all pass: ref_missing_persist, ref_missing_grey, class_ref_missing,
conceal_first_header, lost_header, hdr_poc_repeat, pic_number_reuse, decode_b8, conceal_resume and
sps_enlarged.

Not built or not tested:

- The picture record is read from live registers while its beats are sent. A completion during that
  time can change the in_flight and damaged bits of a reference between two beats.
- With cprms_present_flag = 0 the flags of the previous hrd_parameters( ) are kept as the standard says,
  and ffmpeg's parser instead reads them as 0, so no test covers that case.
- The data of VPS, SPS and PPS extensions other than the range extensions is not parsed.
- A kill takes effect at the next NAL unit boundary. A RASL picture
  skipped in the middle of a stream, an end of sequence NAL unit, long-term pictures with a POC MSB cycle
  other than 0, B-slice list modification and the WPP entry-point limit have no directed test.
- Not tested by a directed test, though built: sps_max_num_reorder_pics not below the value
  of the sub-layer before, the lower bound of log2_min_pcm_luma_coding_block_size_minus3, the
  long-term entries of the RPS signature (only the short-term coding is varied in picture_constants), and
  nal_unit_type or TemporalId differing in a dependent segment.
- A generated picture is made only while a DPB entry besides the new picture's is free. In an RPS of 16 entries
  a grey entry can find none, and it then names slot 0 and takes the POC of the picture held there for its motion
  vector distances.
- The reference model reads the 32 compatibility flags, the four source flags and sub_layer_profile( ) as
  wider fields, and checks neither delta_poc_msb_cycle_lt nor the sub-layer order of the VPS nor the CPB
  order of hrd_parameters( ). A damaged stream that ends or breaks a rule there gives a record at another
  bit, or one that the model does not give.
- A missing VPS is recorded only when the activation of the picture succeeds. When a later activation check
  fails (a PPS limit, the job's buffers or pitch), the reference model records the missing VPS and that
  failure, and nv_hdr only the failure.
- The CRCs of the SPS and PPS records can miss a change with a probability of about 2^-32, and a change
  in the data of an SPS extension other than the range extension is not seen.
- Without blank lines and comments nv_hdr_slice holds about 760 lines, nv_hdr_ctl 650 and nv_hdr_sps 620,
  above the 600-line guide, after the error events of nv_hdr_ctl moved to nv_hdr_err (180). The parts of
  the slice segment header and the SPS that stand apart are already modules of their own (nv_hdr_slice_tail,
  nv_hdr_lists, nv_hdr_lt, nv_hdr_pwt, nv_hdr_entry, nv_hdr_strps, nv_hdr_sps_tail). What is left of each
  is one state machine whose state numbers are the error details of the interface specification, and it
  has not been cut further. nv_hdr_seq holds 480, nv_hdr_pics 480 and nv_hdr 510.
- nv_hdr misses 320 MHz in the whole design. make synth on 7d48c6c gave -175 ps in the large build, from
  nv_bsdma's header ring into the state register of nv_hdr_ctl, and -173 ps in the small build, from the
  field reader into the state register of nv_hdr_ps. Both endpoints are now off the reader's path: the
  parsers' faults and requests are registered at nv_hdr_ctl's inputs, nv_hdr_ps keeps its state until the
  abort, the NAL unit header is decoded from a register, the POC takes its LSBs beside PicOrderCntMsb
  instead of through an adder, the SPS fields of an activation are registered after the choice of the held
  ones, and the requests of the parsers are merged by OR. make synth-unit SYNTH_UNIT=hdr gave +23 ps
  before these changes and +6 ps on 88c67df, whose latest path was the concealment-reference scan of
  nv_hdr_dpb. The scan now registers each entry's distance before the compare, and the unit then gave
  +19 ps, from the state of nv_hdr_slice_tail through the reader into the state of nv_hdr_slice. The
  packed ports of the parameter-set parsers and nv_hdr_err then gave +47 ps on 28b5a35, from the state of
  nv_hdr_pps through the reader into that of nv_hdr_slice. Two further trials gave +18 ps (short Exp-Golomb
  codes decoded for every prefix length at once in nv_hdr_bits) and +10 ps (the POC of a missing RPS entry
  kept without a load enable in nv_hdr_dpb), and neither was kept. After the nuh_layer_id and VPS checks and
  the element-wise reads of profile_tier_level( ) and the SPS extension flags it gave +5 ps on 7051921, from
  the state of nv_hdr_lt into that of nv_hdr_slice, and after the grey entries' POCs +14 ps on 1c4aab8
  (16,541 registers against 15,319), from the state of nv_hdr_slice into itself. The figure moved between +6 and +98 ps
  with small changes of the logic, also of logic off the latest path, and the whole design costs about
  200 ps against it. The paths that remain from the reader into the parsers' own state registers (nv_hdr_slice,
  nv_hdr_sps, nv_hdr_sps_tail) and into the fault registers of nv_hdr_err are within that margin, so the whole
  design is expected to miss on them until the reader and its consumers are shortened further. The whole design has not been timed on these changes, and nv_hdr has
  not been laid out since the 63 ps setup miss recorded in the layout document.
