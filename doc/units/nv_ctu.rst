nv_ctu
------

nv_ctu is the sequencer of the entropy front end. It consumes the slice stream of nv_hdr, drives the arithmetic
decoder in nv_cabac through the bin interface, parses every CTU-level syntax structure of ITU-T H.265 clause 7.3.8
except residual_coding, and emits the cu, pred, lf and tu command streams in decoding order. Residual blocks and
PCM samples are handed to nv_resid as TU headers on the tu stream. Slices that fail are aborted, and the CTUs that
nv_ctl names are emitted as concealed CTUs, so every CTU of a picture leaves nv_ctu exactly once.

Structure
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``nv_ctu``
     - top level: output register slices, stream ownership, neighbour line and entry-point RAMs
   * - ``nv_ctu_intake``
     - slice-stream FIFO, parameter forwarding, weights and entry points, concealment queries, concealed CTUs,
       picture end
   * - ``nv_ctu_pos``
     - CTU position in tile scan, tile bounds and the distance to the right and bottom picture edges
   * - ``nv_ctu_decode``
     - one slice segment: context and engine initialization, substreams, CTU framing, end of segment, errors,
       abort
   * - ``nv_ctu_tree``
     - the coding-tree parser: one state register, two next-state copies and a second step behind each, and
       the step that walks ahead while nv_resid parses
   * - ``nv_ctu_tree_step``
     - next state for one value of the bin in flight, built from the three modules below
   * - ``nv_ctu_step_cu``
     - SAO, coding quad tree, coding unit, PCM and intra-mode syntax
   * - ``nv_ctu_step_tu``
     - prediction units, transform tree, cu_qp_delta and QP derivation, TU headers
   * - ``nv_ctu_step_req``
     - the bin request of a parser state

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 8 60

   * - Port
     - Dir
     - Use
   * - ``i_slice_valid``, ``o_slice_ready``, ``i_slice``
     - in
     - slice stream from nv_hdr
   * - ``o_bin_req``, ``i_bin_rsp``
     - out/in
     - bin interface to nv_cabac
   * - ``o_tu_cmd_valid``, ``i_tu_cmd_ready``, ``o_tu_cmd``
     - out
     - tu stream to nv_resid
   * - ``o_resid_first_valid``, ``o_resid_first_req``
     - out
     - a TU header that needs residual bins is pushed in this cycle, and the first request of its block
   * - ``i_resid_busy``
     - in
     - nv_resid holds the bin interface
   * - ``i_resid_bin_ack``, ``i_resid_bin_pos``
     - in
     - nv_cabac answers a request of nv_resid, and the RBSP bit position after it
   * - ``o_cu_*``, ``o_pred_*``, ``o_lf_*``
     - out
     - cu stream to nv_mvd, pred stream to nv_intra, lf stream to nv_dbf
   * - ``o_progress_valid``, ``o_progress``
     - out
     - one pulse per emitted CTU and one at the picture end
   * - ``o_held``
     - out
     - a record waits for room in an output stream, except in the walk behind a residual wait, when nv_resid
       holds the bin interface
   * - ``o_conceal_query_*``, ``i_conceal_rsp_*``
     - out/in
     - concealment control of nv_ctl
   * - ``i_abort_valid``, ``i_abort``
     - in
     - CTU watchdog expiry of a job
   * - ``i_kill_valid``, ``i_kill``
     - in
     - job limit expiry while the job is in the front end
   * - ``i_job_start_valid``, ``i_job_start``
     - in
     - nv_bsdma takes the next job from ``fe_job``, which clears the killed flag of its slot
   * - ``o_killed``
     - out
     - the job of the picture in work was killed, to nv_resid
   * - ``o_err_valid``, ``o_err``
     - out
     - error events, source ``ERR_SRC_CTU``

Every output stream leaves through an ``nv_skid`` register slice, whose ready is a register, so no output depends
combinationally on an input. The bin request is the exception the architecture allows: it is presented from
registers and the response is used before the next edge.

Slice stream intake
~~~~~~~~~~~~~~~~~~~

``nv_ctu_intake`` pops the slice stream from a 4-entry FIFO. The depth covers the registered pop loop and lets
nv_hdr run a few beats ahead, and nothing depends on a deeper buffer because every beat is consumed in order.

K_PIC beats are forwarded to all four output streams in one cycle and kept whole as ``pic_param_t`` in an
``nv_param_shadow``, and K_SLICE beats likewise as ``slice_param_t``. The fields nv_ctu never reads have no load,
so the synthesis removes their registers. AUX_SCALING beats go to the tu stream. K_SLICE beats go to the cu and lf
streams and are captured. After the last K_SLICE beat, the intake takes the AUX_WEIGHT beats (forwarded to the cu
stream) and the AUX_ENTRY beats. Their number is ``num_entry_points`` plus, when ``weights_present`` is set,
``num_ref_idx_l0`` and for B slices ``num_ref_idx_l1``. Each entry point is stored as the running sum of the
offsets in a 512 x 32 RAM, so the expected start of substream k is the segment's first byte plus word k - 1.

Then the intake sends a concealment query with the segment's address (``segment_addr_ts``), emits the number of
concealed CTUs that nv_ctl answers, from the next expected CTU up to that address, and hands the segment to
``nv_ctu_decode``. K_PIC_END sends a query with ``pic_end`` set, emits the
concealed CTUs that close the picture, and forwards K_PIC_END to all four streams with a progress pulse.

Segment decoding
~~~~~~~~~~~~~~~~

``nv_ctu_decode`` first checks the segment. It is given back unread (``BIN_FINISH``, error ignored) when
nv_ctl set ``skip_slice``, when the job was killed, when the next expected CTU is not the segment's address, or when
it is a dependent segment and the previous segment of the picture did not end cleanly.

For each CTU the decoder reads three neighbour-line entries (above, left, above right), builds the
``ctu_info_t`` record, and starts the substream when needed. Contexts follow clause 9.3.1: ``BIN_INIT_CTX`` at the
first CTU of a tile or of an independent segment, ``BIN_LOAD_WPP`` at the first CTU of a row in a tile when the
CTU above and to the right is available (same slice and tile), otherwise ``BIN_INIT_CTX``, and ``BIN_LOAD_DEP`` at
the start of a dependent segment that does not start a row or tile. ``BIN_INIT_ENGINE`` follows. In a picture
one CTU wide the CTU above and to the right never exists, so every row starts with ``BIN_INIT_CTX``.

The CTU is framed by K_CTU on all four streams, parsed by the tree, and closed by K_CTU_END with a progress pulse
and a neighbour-line write. ``BIN_SAVE_WPP`` follows the second CTU of each row of a tile when
entropy_coding_sync is enabled. end_of_slice_segment_flag is a ``BIN_TERMINATE``. When it is 1, ``BIN_SAVE_DEP``
and ``BIN_FINISH`` end the segment. When it is 0 and the next CTU starts a tile, or a row with entropy_coding_sync,
end_of_subset_one_bit (``BIN_TERMINATE``, must be 1) and ``BIN_ALIGN`` precede the next substream, and the
escaped position after the alignment must equal the entry point. That position is registered and compared with
the entry point in the cycle after the alignment, and the segment's data start is taken from the registered
position in the cycle after ``BIN_INIT_ENGINE``, so that nv_cabac's advance of the read position does not reach
the parse state in the cycle of the response.

The data of a substream never reaches into the next one, so the read position is also checked at every CTU end. In
the cycle after end_of_slice_segment_flag, its escaped position and the low bits of its RBSP position are taken
from registers, the entry RAM is read again for the current substream, and the compare is registered in turn. When
a further entry point exists and the last bit read lies in the next substream's first byte or after it, the segment
fails before the next CTU starts. It fires at the end of the CTU in which the read position passes the entry point,
where the check at the alignment would wait for the end of the CTU row or tile. nv_cabac's escaped position leaves
out an emulation-prevention byte inside the bits of the request itself, so it can only be low, and a conforming
stream never trips the check.

Neighbour line
~~~~~~~~~~~~~~

One entry per CTB column (``MAX_PIC_WIDTH`` / 16 entries, a 1R1W RAM) holds the last CTB written in that column:
its concealed flag, SliceAddrRs, SAO parameters and the CtDepth and cu_skip_flag of its bottom row per 8 columns.
In tile scan the entry of column x holds CTB (x, y - 1) and the entry of column x - 1 holds CTB (x - 1, y) when CTB
(x, y) starts, so one read each gives the above, left and above-right CTBs. The above-left CTB is the above entry
of the previous CTU. When the previous CTU is concealed, the intake reads that entry while it emits the concealed
CTU and before it overwrites it, so a segment that resumes after concealment still sees its above-left CTB. A
neighbour is available when it lies in the same tile, is not concealed and has the same SliceAddrRs. A concealed
CTB writes its entry with SliceAddrRs all ones, which matches no slice. Entries of earlier pictures are never read,
because each read is guarded by the tile bounds and every earlier CTU of the picture has been written.

Coding-tree parser
~~~~~~~~~~~~~~~~~~

The parser is one state machine whose state is one packed register (``tree_state_t``). The bin request of the
current state is part of that register. ``nv_ctu_tree`` computes the next state twice, once with the returned bin
equal to 0 and once equal to 1, and selects with ``rsp.value[0]``, so the path from the returned bin to the request
register is one multiplexer. Each next state carries its own next request, computed by ``nv_ctu_step_req`` from the
state it enters. Phases that emit records issue no bin, and phases that read bins emit no record.

Behind each copy sits a second step. When a copy lands on a decision that needs no bin (``T_SAO_COMP``,
``T_CQT_NODE``, ``T_CQT_NEXT``, ``T_CU_START``, ``T_MVD_COMP``, ``T_TT_NODE``, ``T_TT_NEXT``), the second step takes
it in the same cycle. When a
copy that pushed nothing lands on a record phase (``T_SAO_EMIT``, ``T_CU_EMIT``, ``T_PU_EMIT``, ``T_TU_Y``,
``T_TU_CB``, ``T_TU_CR``, ``T_CU_END``), the second step emits those records in the same cycle, or holds in the
phase while a stream has no room. The records of a second step depend on the bin and are selected with it, so they
reach the output register slices one multiplexer after the bin. Both second steps start from registers and the
constant bin of their copy, so the bin still only selects.

Bypass bins that follow each other in the syntax are requested together, up to four a request, with the first
bin in the highest bit of the value. The runs are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Syntax elements
     - Requests
   * - sao_offset_abs
     - truncated unary, ``BIN_BYPASS_UNARY`` of up to four bins, each offset on its own
   * - sao_offset_sign of the non-zero offsets, then sao_band_position
     - one run of 5 to 9 bins, the first request always four bins
   * - bin 1 of sao_type_idx, sao_eo_class, bin 3 of part_mode, the bypass bins of intra_chroma_pred_mode,
       mpm_idx, merge_idx and ref_idx
     - one request each, the unary ones as ``BIN_BYPASS_UNARY``
   * - rem_intra_luma_pred_mode
     - four bins and one bin
   * - abs_mvd_minus2 prefix
     - ``BIN_BYPASS_UNARY`` of four bins
   * - abs_mvd_minus2 suffix and mvd_sign_flag, with the sign of y when y has no abs_mvd_minus2
     - one run; with no abs_mvd_minus2 for x, the signs of x and y are one request of two bins
   * - cu_qp_delta_abs suffix, cu_qp_delta_sign_flag
     - one run in requests of up to four, with the sign last (a cu_qp_delta_abs below 5 has no suffix, and its
       sign is one request)

The first request of a run never depends on the bins returned before it, so the bin only selects. The sum of an
Exp-Golomb value, the range check of an mvd or a cu_qp_delta and its signs take the cycle after the run.

The coding quad tree runs on a 4-level split stack that holds the child index of each depth. A node splits on
split_cu_flag, or without a flag when it crosses the right or bottom picture edge and is larger than the minimum
coding block. A child that starts outside the picture is skipped. The transform tree uses the same scheme with
five levels and the chroma cbf of each depth.

Context increments use per-row and per-column registers inside the CTB instead of a block map. In z-scan the
last coding block written in an 8-sample row (or column) left of (or above) the current block is the neighbour
that clause 9.3.4.2.2 names, so one register per row and column gives CtDepth, cu_skip_flag and QpY, and one per
4-sample row and column gives IntraPredModeY. The row registers carry over from the left CTB, and the column
registers are loaded from the neighbour line at each CTU start.

Intra modes follow clause 8.4.2 with the candidates at (xPb - 1, yPb) and (xPb, yPb - 1). A candidate is DC when it
is unavailable, not intra, PCM, or above the CTB. The candidate list and its ascending order are formed from
registers while the mode's bins are read, and the mode is derived in the cycle of its last bin (mpm_idx or the
last bit of rem_intra_luma_pred_mode). The ascending order is kept in the parser state from the cycle of the
first four bits of rem_intra_luma_pred_mode, so the last bit only adjusts the mode. The chroma mode follows table 8-2 for 4:2:0.

QP derivation follows clause 8.6.1. A quantization group starts at every quad-tree node of size
Log2MinCuQpDeltaSize or more, where CuQpDeltaVal and IsCuQpDeltaCoded are cleared. qPY_PREV is SliceQpY at the
first group of a slice, a tile or (with entropy_coding_sync) a CTB row, and otherwise the QpY of the previous
coding unit. QpY is computed for every coding unit with the CuQpDeltaVal it sees, so a skipped coding unit ahead of
the delta in its group keeps qPY_PRED. The wrap of clause 8.6.1 uses one add and one compare, with no modulo.

Residual handoff
~~~~~~~~~~~~~~~~

A TU header whose block needs bins (cbf or pcm) is pushed, and the parser then presents no request until the tu
register slice is empty and ``i_resid_busy`` is low. nv_resid drops busy in the cycle after its last bin. While the
tree waits, its two step copies stand for busy and idle instead of the two bin values, and busy selects between
them as a returned bin would, so the next request can follow in the next cycle. Headers with cbf 0 need no wait.

The wait does not hold the parser. A third step walks the phases behind the wait that need no bin, one a cycle,
while nv_resid parses: the chroma headers of the transform unit (so nv_resid queues them behind the luma block),
the next transform-tree node, the end of the coding unit with its records and the next quad-tree node. The walk
stands in for the copy of busy and starts from registers, so both copies keep the registered state as their
input. It stops at the first phase that needs a bin, whose request then goes out in the cycle after busy falls.

In the cycle a header with cbf set is pushed outside a residual wait, ``o_resid_first_valid`` is high and
``o_resid_first_req`` holds the first request of its block (transform_skip_flag, or bin 0 of
last_sig_coeff_x_prefix), formed by the rule of nv_resid's block start from each copy's header before the bin
selects. nv_resid can present that request in the next cycle, while the header is in the tu register slice.
Headers pushed by the walk or at the end of a wait are not announced, so ``i_resid_busy`` stays off this output.
nv_resid is still parsing then and takes such a header from its input.

PCM follows pcm_flag (``BIN_TERMINATE``) with ``BIN_ALIGN`` for pcm_alignment_zero_bit, one PCM header per
component (nv_resid reads the samples), and ``BIN_INIT_ENGINE`` after the last one.

Stream formats
~~~~~~~~~~~~~~

The parameter beats are forwarded as ``param_beat_t`` in the low bits of the payload, and K_CTU carries
``ctu_info_t``. K_CTU_END, K_ABORT and K_PIC_END carry a zero payload. Records of one CTU, in order:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stream
     - Records
   * - cu
     - K_CTU, then per coding unit one K_DATA ``cu_pu_t`` per PU (intra and PCM: one, part_idx 0, PU = CU), K_CTU_END
   * - pred
     - K_CTU, then per coding unit PRED_CU, then one PRED_TU per transform block and component in the order of the
       tu stream, K_CTU_END
   * - lf
     - K_CTU, LF_SAO, then per coding unit its LF_TU records followed by LF_CU, K_CTU_END
   * - tu
     - K_CTU, one TU_HEADER per transform block and component (luma, Cb, Cr of each transform unit), K_CTU_END

Where the record layouts leave a choice, nv_ctu decides as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Meaning
   * - LF_CU position
     - after the LF_TU records of its coding unit, because QpY is known only after the first coded TU
   * - ``lf_cu_t.qp_y``
     - QpY, 7-bit two's complement (-12 to 51 at 10 bits)
   * - ``tu_cmd_t.qp``
     - Qp' of the component: QpY + QpBdOffsetY for luma, the 4:2:0 table value of clause 8.6.1 plus QpBdOffsetC
       for chroma
   * - ``tu_cmd_t.x``, ``y``
     - luma position of the block in the CTB (for a 4x4 chroma block after four 4x4 luma blocks, the position of
       their 8x8 parent)
   * - ``tu_cmd_t.log2_size``
     - size in samples of the block's own component
   * - ``tu_cmd_t.intra_mode``
     - IntraPredModeY of the PU holding the block (luma), IntraPredModeC (chroma), DC for PCM, 0 for inter
   * - ``tu_cmd_t.last_in_cu``
     - set on the last TU header of the coding unit
   * - transform tree absent
     - skipped coding units and rqt_root_cbf 0 send no TU_HEADER and no PRED_TU
   * - ``pred_cu_t.luma_mode_1`` to ``_3``
     - DC unless the coding unit is NxN intra
   * - ``pred_cu_t.chroma_mode``
     - IntraPredModeC of an intra coding unit, DC for inter, skipped and PCM coding units
   * - ``pred_cu_t.pred_mode``
     - PRED_SKIP, PRED_INTER, PRED_INTRA or PRED_PCM
   * - ``cu_pu_t.inter_dir``
     - 1 L0, 2 L1, 3 bi; 0 for merge, skip and intra
   * - ``cu_pu_t.mvd_l1``
     - zero when mvd_l1_zero_flag applies
   * - ``lf_tu_t.cbf_luma`` of PCM
     - 0, with one LF_TU covering the coding unit
   * - ``ctu_info_t.first_in_slice``
     - first CTU of the slice segment
   * - ``ctu_info_t.filter_left``, ``filter_top``
     - the CTB edge exists, the neighbour is not concealed, and it is in the same tile and slice or the
       loop_filter_across_tiles and slice_loop_filter_across_slices flags allow it

A concealed CTU is one CTB-sized inter coding unit: K_CTU with ``concealed`` set, ``slice_addr_rs`` all ones and
no neighbour available; a cu_pu_t with pred_mode PRED_INTER, 2Nx2N, inter_dir 1, merge off and zero motion
difference; a PRED_CU whose four luma modes are DC, as for every inter coding unit, with no PRED_TU; LF_SAO zero and an LF_CU of the CTB size with the slice QP; no TU header.
The CU covers the whole CTB even at the picture edge, and consumers clip it.

Flow control and deadlock
~~~~~~~~~~~~~~~~~~~~~~~~~

Framing records (K_PIC, K_CTU, K_CTU_END, K_ABORT, K_PIC_END) are pushed to all four streams in one cycle, and a
TU header is pushed with its PRED_TU (and LF_TU for luma) in one cycle. Between framing records each stream
advances on its own, and nv_ctu never waits for one stream while another holds a record that depends on it. Within
a CTU the pred stream runs ahead of the tu stream by one PRED_CU per coding unit, the cu stream runs ahead of
the others by at most the four PU records of a coding unit, and the lf stream leads by LF_SAO and trails by
LF_CU. nv_ctu itself joins no stream. The consumers that join streams (nv_intra for pred and resid, nv_dbf for lf
and edge) must hold at least a CTU's lead of the stream that runs ahead.

nv_ctu waits on nv_resid only through ``i_resid_busy`` after a header that needs bins, and nv_resid finishes a
block without any nv_ctu output. The answers to nv_resid's requests are watched only for the CTU size.

The CTU size is the bit position of the latest answer to either unit less the position at which the CTU began,
so it includes the residual and PCM bits read by nv_resid. nv_resid's answers are registered once before they
are counted, and the size and its comparison with 5 x RawCtuBits / 3 are further registered steps off the bin
loop, so the figure trails the last answer by up to five cycles. D_CTU_CLOSE holds K_CTU_END until four cycles
have passed without an answer, because an excess found in the CTU's last bins would otherwise be missed. The
check runs in D_TREE and D_CTU_CLOSE, and an excess aborts the CTU like any other error inside it.

Errors
~~~~~~

An error event carries the job, the slice address (SliceAddrRs, the first CTU of the independent segment, also in a
dependent segment), the CTU address (raster scan), the RBSP bit position after the last completed request and a
detail code (``syntax_elem_e`` of nv_ctu_pkg). Since each bypass bin is one bit, a fault whose bin lies inside a
bypass answer is recorded at the bit after that bin: an Exp-Golomb prefix that takes k past 16, and an mvd x out of
range whose sign is followed by the sign of y in the same run. The NAL byte offset is that of the data port, which
nv_cabac returns with every answer. Errors found after a CTU's end_of_slice_segment_flag and before the next CTU's data (the segment
bound, end_of_subset_one_bit, alignment, entry point, engine initialization and trailing bits) carry the address of
the CTU that ended. A segment that runs to the picture end therefore names its last CTU, never an address outside
the picture.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Class
     - Detail
     - Raised when
   * - SYNTAX_RANGE
     - QP_DELTA, MVD
     - CuQpDeltaVal outside -(26 + QpBdOffsetY/2) to 25 + QpBdOffsetY/2, an mvd outside -2^15 to 2^15 - 1, an
       Exp-Golomb prefix longer than 16
   * - (class from nv_cabac)
     - ALIGN, ENGINE_INIT
     - ``BIN_ALIGN`` or ``BIN_INIT_ENGINE`` fails; nv_cabac gives the class in ``value[3:0]`` (CABAC_OFFSET,
       TRUNCATED or SYNTAX_RANGE)
   * - TRUNCATED
     - the element
     - a regular, bypass or terminate request fails
   * - END_OF_SLICE
     - SLICE_BOUND
     - the segment reaches ``end_addr_ts`` or the picture end with end_of_slice_segment_flag 0
   * - END_OF_SLICE
     - END_OF_SUBSET
     - end_of_subset_one_bit is 0
   * - RBSP_LEFTOVER
     - ENTRY_POINT
     - a substream ends at another escaped position than its entry point, there are more substreams than entry
       points, or fewer at the segment end; or, after end_of_slice_segment_flag equal to 0, the last bit read
       lies at or after the next substream's entry point
   * - RBSP_LEFTOVER
     - TRAILING
     - ``BIN_FINISH`` fails
   * - CTU_BITS
     - CTU_SIZE
     - 3 x (bits of the CTU) exceeds 5 x RawCtuBits, checked while the CTU is parsed and before it closes. The
       record gives the bit position at which the CTU began.
   * - SLICE_ORDER
     - SEGMENT_ADDR
     - a segment that is decoded had CTUs concealed ahead of it by its query, the previous segment of the picture
       ended with end_of_slice_segment_flag 1 and passed ``BIN_FINISH`` and its entry-point count, and
       ``follows_refused`` is clear in the segment's record. The record gives the segment's SliceAddrRs, its
       slice_segment_address and the ``nal_offset`` and ``addr_bit`` of its record, and the segment is decoded.

merge_idx, ref_idx_l0, ref_idx_l1, mpm_idx, intra_chroma_pred_mode, part_mode, inter_pred_idc, sao_type_idx,
sao_offset_abs and the last_sig_coeff prefixes have truncated binarizations whose cMax is the largest value the
standard allows, and rem_intra_luma_pred_mode, sao_band_position and sao_eo_class are fixed-length codes whose
every value is legal. None of them can be decoded out of range, so they need no check. The unbounded
Exp-Golomb values (cu_qp_delta_abs, abs_mvd_minus2 and, in nv_resid, coeff_abs_level_remaining) are the ones
checked. No other constraint of clause 7.4.9 on the CTU-level syntax of Main and Main 10 limits a value that the
binarization can give.

An error inside a CTU aborts it: K_ABORT on all four streams, a wait until nv_resid is idle, ``BIN_FINISH`` to give
the NAL unit back (its error ignored), and the next segment or the picture end conceals from that CTU. An error
between CTUs ends the segment the same way without K_ABORT. A watchdog abort does the same once the outstanding
request has completed (a request is never withdrawn) and raises no event of nv_ctu.

A kill ends the job's data wherever nv_bsdma's fetch stood, so the end of that data is no bitstream error. nv_ctu
keeps a killed flag per job slot, set by ``i_kill`` and cleared when ``i_job_start`` names the slot, which happens
before any kill of the job that takes the slot. A kill that comes while an earlier picture is still in work is
therefore kept until the killed job's picture arrives. While the flag of the current picture's job is set, no error
event is raised, the segment in work stops as after a watchdog abort, and the picture's further segments are given
back without a query until K_PIC_END. ``o_killed`` carries the flag to nv_resid, whose blocks all belong to the
picture in work, because nv_ctu waits for nv_resid to be idle before it leaves a segment.

Status
~~~~~~

Built: everything above. The RTL is clean under Verilator ``-Wall`` except ``NUM_STREAMS`` (unused, fixed by the
top level), clean under slang, and passes the synthesis front-end check for latches, loops and drivers.

Tested by ``dv/ctu`` (the testbench stands in for nv_cabac with a scripted bin server, for nv_resid with a busy
model, and for nv_ctl; expected bins and records are derived from the standard, with a small neighbour model in
the testbench for split and skip contexts and the most probable modes):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - intra_split
     - 64x64 CTU split to 8x8, intra 2Nx2N and NxN with MPM and remaining modes, chroma modes with the mode-34
       substitution, transform trees and TU headers
   * - edge_split
     - 200x120 picture, implicit splits at the right and bottom edges, split contexts across CTUs
   * - inter
     - skip CU with merge_idx 2, AMP 2NxnU with a merge PU and an AMVP PU from list 1 (ref_idx, EG1 mvd, signs)
   * - qp_delta, qp_delta_10bit
     - quantization groups of 32x32, a skipped CU before the delta keeps qPY_PRED, delta through the EG0 suffix,
       a one-bin suffix and the sign in one request, qPY_PRED from left, above and previous group, chroma Qp'
   * - pcm
     - pcm_flag, alignment, three PCM headers with busy waits, engine reinitialization, PCM neighbour as DC
   * - wpp_narrow, wpp_wide
     - one-CTU-wide picture (context initialization at every row) and 2x2 picture (WPP store and load), entry
       points
   * - tiles
     - two tile columns: tile scan, tile_idx, substream at the tile start, no neighbours across the boundary
   * - sao
     - band and edge syntax, sign and band position, merge left and up through the neighbour line
   * - transquant_bypass
     - cu_transquant_bypass_flag in every record of its coding unit
   * - dependent
     - dependent segment loads the stored contexts and keeps the slice identity
   * - conceal_up_left
     - a dependent segment that resumes after a concealed CTU: its first CTU keeps the above-left CTB of its own
       slice (damage stream d0505 of seed 1 lost it, and 71 Cb samples were predicted from substituted references),
       and SLICE_ORDER names the dependent segment's slice for the lost segment before it
   * - dependent_error
     - END_OF_SLICE in a dependent segment at the picture end: the record names the slice (SliceAddrRs 0), not the
       segment's first CTU
   * - abort_conceal, watchdog, kill
     - abort mid-CTU, concealment before the next segment and at the picture end, watchdog and kill with an
       outstanding request
   * - kill_ahead
     - a kill of the next picture's job while the picture before it is decoded: the killed picture's segment is
       given back unread and without a query, and the whole picture is concealed at its end
   * - kill_finish
     - a kill while ``BIN_FINISH`` is outstanding, which then fails: no RBSP_LEFTOVER
   * - slice_gap
     - five one-CTB segments with CTU 1 and CTU 3 lost: SLICE_ORDER with the NAL offset and address bit of the
       record for the segment after the clean first one, none for the segment whose record has
       ``follows_refused`` set, and both segments decoded (``slice_gap_bp`` with backpressure)
   * - entry_overrun
     - end_of_slice_segment_flag that leaves the read position exactly on the next entry point at a byte
       boundary (legal), then one bit past it (RBSP_LEFTOVER for that CTU with the flag's bit position, and no
       end_of_subset_one_bit read)
   * - mvd_range
     - an AMVP PU whose mvd is -32768 for x, the lowest legal value, and +32768 for y: SYNTAX_RANGE after the sign
       of y, with every bin of both components read
   * - end_of_subset
     - end_of_subset_one_bit of 0 after the first CTU row of a WPP picture: END_OF_SLICE for the CTU that ended
   * - trailing
     - ``BIN_FINISH`` fails after the segment's last CTU: RBSP_LEFTOVER for that CTU, which stays decoded
   * - qp_delta_prefix
     - the EG0 prefix of cu_qp_delta_abs takes k past 16 at the first bin of an answer of four ones: SYNTAX_RANGE
       at the bit after that bin, three bits before the answer's end
   * - mvd_range_x
     - an mvd x of +32768 whose sign run also holds the sign of y: SYNTAX_RANGE at the bit after the sign of x,
       one before the run's end
   * - end_of_slice, end_of_picture, entry_mismatch, syntax_range, init_errors
     - END_OF_SLICE at the next segment and at the picture end, RBSP_LEFTOVER, SYNTAX_RANGE, CABAC_OFFSET and a
       skipped segment, each record naming the CTU the standard's syntax belongs to
   * - wide
     - 4096x32 picture of 16x16 CTBs: 256 CTB columns through the position walker, the neighbour line (split
       contexts from the line at every column) and above-right availability at the last column
   * - ``*_bp``
     - the same with random output backpressure, bin stalls, longer busy periods and a random start state

Every directed test also checks, in order, the first request that goes out beside each coded TU header against
the contexts of clause 9.3.4.2.3 and of transform_skip_flag. Only the QP and CTU size tests send coded blocks, so
the request is checked mostly at the top level, where nv_resid asserts that it equals the request of its own
block start.

The clip tests (``clip_*`` in ``make test-ctu``, every clip of ``dv/tests/cases`` in ``make test-ctu-clips``) take
their stimulus and expected values from the reference model's dumps. The slice stream is built from
``slices.txt``, and the bin server replays ``bins.txt`` in order. Each request must match the model's next step
in operation, context index, bypass count, raw width and initialization values, and is answered with the model's
bins. Context store and load requests and ``BIN_FINISH`` have no step of their own. The residual steps (a regular
bin of a residual context, PCM reads, and the bypass bins after them) are taken by a stand-in for nv_resid, which
raises ``i_resid_busy`` from the first coded TU header after a request until a CTU-level step is next. Escaped
positions are made up from the entry points, so that every substream ends on its entry point, and every other
request answers with the substream's second byte, because the dumps hold no byte positions. The cu, pred, lf
and tu streams are compared record by record with ``cu.txt``, ``pred.txt``, ``lf.txt`` and the headers of
``tu.txt`` (with ``transform_skip`` and ``num_groups`` zero), with the K_PIC, K_SLICE and K_AUX beats expected as
sent. Concealment queries, progress pulses and the absence of error events are checked as well. The clips are
clean, so concealment, aborts and errors stay with the directed tests. All 72 clips pass ``make test-ctu-clips``.

Two departures of the model's dumps are taken care of in the testbench. ``pred.txt`` holds 0 as the chroma mode
of a coding unit that is not intra, and the testbench expects DC as above. ``slices.txt`` writes ``width_ctbs`` in
8 bits, so the testbench takes the count from the width.

The CTU size tests (``ctu_bits_under``, ``ctu_bits_over``) code a 64x64 merge CU at 8 bits whose four 32x32
luma blocks are coded. The stand-in for nv_resid answers each block with one acknowledge that moves the bit
position by a set count, 20,400 bits under the limit and 20,480 bits over it, so the CTU takes 81,612 or 81,932
bits against 5 x RawCtuBits / 3 = 81,920 (RawCtuBits 49,152). The excess is reached only by the last block, and
the test expects CTU_BITS with the bit position of the CTU start, K_ABORT and the CTU concealed at the picture
end. The clip tests tie ``i_resid_bin_ack`` low, so there the count holds nv_ctu's own bins only.

Not tested: tile rows, 10-bit SAO offsets, pictures of several slices with tiles and WPP together, and the bins-per-cycle figure, which needs the
top level (``make perf-bins``). Every test prints its worst CTU in cycles from K_CTU to K_CTU_END on the lf stream.

``make perf-bins`` measures 1.256 bins per busy cycle on the intra QP 22 clips (115,753 bins in 92,139 busy
cycles). In the same run the counters of nv_cabac and nv_resid give 1,163 idle cycles at 1,099 changes of the bin
interface from nv_ctu to nv_resid, 77 at the changes back, 1,356 at 779 blocks that nv_resid started behind
another one, and 10,420 idle live cycles in all. The hand-off is therefore not yet free of bubbles. A header pushed
while nv_resid still finishes the block before it waits for that block's level commit, group store and
header push, and the chroma blocks queued behind a luma block start one or two cycles after its last bin (see
the nv_resid document and ``resid/handoff`` in the known issues). The parser also spends cycles without a request
on the QP update after cu_qp_delta (two cycles before the TU header), on a decision or record phase that follows
another one outside a residual wait, and on the steps between CTUs in ``nv_ctu_decode``.

The intra modes of the four parts of an NxN coding unit are one bypass run in the syntax, but they are still
requested part by part (mpm_idx as one truncated unary request, rem_intra_luma_pred_mode as four bins and one
bin). A request that holds bins of two parts would derive the first part's mode from returned bins other than the
last one, which puts the candidate compares and adds of the derivation behind the returned value in the bin loop.
The length of mpm_idx is known only from its bins, so a fixed-length request can pass its end. Grouping the run
needs the modes derived in a cycle after their bins.

The regular-bin loop runs from the request register through nv_cabac and back into the tree state. By the
synthesis estimate of ``make synth`` (large build, slow corner, 320 MHz) it does not close. The worst paths of
nv_ctu are the returned bin count to the tree state (-85 ps, 30 cells), the request from ``u_decode.req_r`` to
``o_bin_req`` (-69 ps) and ``i_resid_busy`` to the tree state (-57 ps). nv_cabac misses by 11 ps and nv_resid by
13 ps. The estimate moves by tens of picoseconds between nearly equal netlists, because the tool gives every path
the effort of the worst one: a run on this design before its last two changes, which touch no path into the
tree state, gave -41 ps for the request path and better than -17 ps for the others. The same estimate gave -32 ps for the bin
count path and -24 ps for ``i_resid_busy`` to ``o_held`` before the walk and the grouped bypass runs, so these
paths are now longer. The loop has not been retimed.
