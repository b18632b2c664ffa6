Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working concrete cases through
it, and a second review of the plan followed later. Each row gives the failing case, its severity, the fix
taken into the architecture, and the test or run that covers it. A test that does not exist yet, or does not
pass yet, is named as such and appears in the known-issues list of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A 10-bit 64x64 bi-predicted skip CU with fractional motion needs about 34 KB of reference lines. Locking
       the whole PU before filtering fills the 32 KB cache with locked lines and the reference cache hangs.
     - high
     - Prediction blocks of at most 32x32 luma per list, and lines locked for blocks not yet filtered never
       exceed half the cache.
     - nv_inter splits PUs into blocks of at most 32x16 luma per list (finding 14 tightened the bound) and
       locks lines only until the vertical filter has passed their last row; assertions p_young_cap,
       p_young_set_cap and p_oldest_finds_line in the reference cache. nv_inter suite perf_pu64 (one 64x64
       bi-predicted 10-bit PU with fractional motion); 10-bit B clips at the top level (b10_hier_72x40,
       b10_aq_qp_delta, b10_sao_tmvp).
   * - 2
     - With all 48 reference reads on one ID, in-order return makes every fill wait behind the slowest read,
       and a 64x64 bi-predicted CTU takes about 1,500 cycles of reads alone.
     - high
     - Reference reads spread over IDs 8 to 15 with 6 credits each.
     - nv_axi suite (basic, heavy_backpressure: per-ID order, credits and routing); the CTU-cycle figure on the
       inter clips under the memory model (misses the target, see the README).
   * - 3
     - A skipped CU decoded before its quantization group's cu_qp_delta keeps the predicted QP while later CUs
       of the group take the delta, so one QP per group gives deblocking the wrong beta and tC.
     - high
     - The lf stream carries QpY per CU.
     - nv_ctu suite (qp_delta, qp_delta_10bit); the clips b8_aq_qp_delta and b10_aq_qp_delta, made by x265
       with adaptive quantization, decode bit-exact at the top level.
   * - 4
     - Entry points count emulation-prevention bytes. A WPP substream holding one 00 00 03 01 has one RBSP byte
       less than its entry point says, so a check in RBSP bytes aborts a clean slice.
     - high
     - The rings report the removed-byte count with each position and substream ends are checked in escaped
       bytes.
     - nv_bsdma suite (epb_split, random: removed counts at every position); nv_ctu entry_mismatch; the
       writer streams writer_wpp and writer_tiles_explicit hold an emulation-prevention byte inside a
       substream (decoded by the reference model; at the top level the tiles stream still differs, see the
       README).
   * - 5
     - A greater-1 context depends on the previous bins. A bin passed out of the decoder through a register and
       back through the requester's register costs two cycles for every dependent bin.
     - high
     - The bin interface answers in the same cycle, and the requester precomputes both next requests and
       selects with the returned bin.
     - nv_cabac suite (basic, mixed: back-to-back dependent greater-1 chains chosen from the returned bin); the
       bins-per-cycle figure on the intra QP 22 clips (see the README).
   * - 6
     - A DECERR on a descriptor read returned zeros, so the fetch followed next = 0 forever and in-order
       completion hung every stream. A job-limit expiry of a job already in the back end aborted another
       stream's slice. A full error FIFO kept the expiry from being handled.
     - high
     - A job-limit expiry ends its own job and leaves the front end alone when the job has left it; BUS errors
       on descriptor and parameter-set reads end the job's bitstream; at most 64 descriptors a job; handling
       does not depend on room in the error FIFO; waiting for completion room does not count.
     - nv_bsdma suite (desc_error, desc_limit); nv_ctl suite (job_limit in the front end and the back end,
       errors with a full error FIFO); top-level tests err_fifo_full, job_limit, ctu_watchdog, queue_full
       (descriptor DECERR) and desc_loop (two descriptors pointing at each other: one BUS record with detail 3,
       no picture). A full error FIFO during damage has no top-level test yet, and the damage campaign found a
       truncated slice header after which the job never completes (see the known issues).
   * - 7
     - A bit flip early in one of 17 one-row slices desynchronizes CABAC, and end_of_slice_segment_flag comes
       out 1 on about 0.5 % of CTUs, so the slice runs over the CTUs of the next.
     - high
     - A look-ahead scanner gives nv_hdr the next segment's address, which bounds the slice in decode.
     - nv_hdr suite (segments: the next segment's address from the look-ahead); at the top level the damage
       campaign flips slice data of b8_slices (two slices a picture) and compares the records and concealed CTUs
       with the model, and top-level test slice_overrun runs the first slice of a b8_slices picture into the
       second one's first CTU.
   * - 8
     - A flipped bit enlarges pic_height_in_luma_samples from 720 to 976, every range check passes, and the
       next IDR writes 480 KB past its buffers into another stream's pictures.
     - high
     - The job carries the largest picture its buffers hold, nv_hdr refuses an SPS that does not fit, and
       nv_axi drops and records any write beat outside the job's buffers.
     - nv_hdr suite (sps_too_big: refused with no write); nv_axi suite (bounds); the memory model's
       out-of-bounds check in every top-level test and in the damage campaign (SPS flips, swapped and spliced
       parameter sets, spliced IDR pictures); top-level test sps_enlarged (an SPS edited to 64x96 against
       64x64 buffers: UNSUPPORTED, no picture, no write outside the buffers).
   * - 9
     - Expanded 4:2:0 scaling lists take 4,064 bytes against a 2 KB PPS slot, and an SPS with lists, 64
       short-term RPS and 32 long-term entries exceeds 4 KB.
     - high
     - Scaling lists stored coded (1,000 bytes) and expanded in nv_itq; record layouts with their largest
       sizes in the specification; active records in SRAM.
     - nv_hdr suite (sps_largest, pps_neighbour).
   * - 10
     - With pic_output_flag 0, or no_output_of_prior_pics_flag on an IDR, ffmpeg drops pictures that the
       completion record could not tell apart, and the conformance window was missing.
     - medium
     - The completion record carries PicOutputFlag, IRAP, NoOutputOfPriorPicsFlag, the conformance window,
       sps_max_num_reorder_pics and the latency limit.
     - writer streams writer_output_flags and writer_conf_window; the testbench host writes pictures in output
       order from the completion records (writer_conf_window decodes bit-exact at the top level).
   * - 11
     - A duplicated first slice, or a flipped first_slice_segment_in_pic_flag, ended the picture and dropped
       every later clean slice.
     - medium
     - Such a segment, or one whose POC or PPS id differs from the picture's, is recorded as SLICE_ORDER and
       skipped.
     - nv_hdr suite (duplicate_slice); top-level tests duplicate_first_slice (the first slice of a picture
       repeated in its job) and class_slice_order (a repeated second slice, which raises no record: a known
       issue); duplicate_nal streams of the damage campaign. The flipped first_slice_segment_in_pic_flag case
       has no directed test.
   * - 12
     - Offset below range holds after initialization for any input and nearly every bin string is legal, so a
       desynchronization shows only at a substream or slice end, far beyond 2 CTUs in wide slices.
     - high
     - The CTU_BITS check, the next-slice bound, the premature-end and leftover-bits checks and the entry-point
       checks. The 90 % figure stands.
     - the damage campaign (make damage-campaign, and make damage-ci for 55 of its streams) with the share of
       flagged slices, the detection distance and a printed list of misses.
   * - 13
     - A one-CTU-row picture that references the previous one waits for its last write, and every job pays
       about 1,300 cycles of descriptors, first data and parameter-set loads.
     - medium
     - A per-picture row in the budget, loads skipped when unchanged, separate sample and motion-field
       watermarks, the front end running into the next job, and the figure taken over all inter clips.
     - ``make perf-ctu``: 2,057.8 cycles per 64x64 CTU over every inter clip, with a per-picture overhead of
       780.5 cycles beside it; nv_dbf suite three_pictures (each picture starts before the previous one has
       left) and the nv_sao watermark check before pic_done.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - Pictures in flight were matched by the host's tag. With one tag for every job, a finished reference
       looks like the picture being written, waits for that picture's watermark, and the back end deadlocks.
     - high
     - Jobs in flight are identified by their queue slot, and a DPB entry stays "in flight" only until the
       completion of the job that writes it. A finished reference is read at once. The tag is only echoed.
     - Top-level test same_tag: b8_wpp_ctu16 with tag 0 on every job decodes equal to ffmpeg. nv_hdr's suite
       has no such test.
   * - S2
     - The reference-read budget counted rows of whole PUs. With 32x32 prediction blocks a 64x64
       bi-predicted PU needs 464 row reads, and sixteen 16x16 bi-predicted PUs about 1,088, which at 48 reads
       in flight is 5,100 cycles for a CTU.
     - high
     - The tiled reference copy and the 2D-tiled reference cache of the third review below.
     - nv_inter suite perf_bi16 (sixteen 16x16 bi-predicted 10-bit PUs, within 2,300 cycles) and perf_bi8;
       the CTU-cycle figure of make perf-ctu (still over the target, see the README).
   * - S3
     - A slow host leaves the completion FIFO full, clean pictures back up into the front end, and the CTU
       watchdog aborts a clean slice.
     - high
     - The CTU watchdog does not count cycles in which the front end is held by a full output stream.
     - nv_ctl suite (watchdog_held: the completion FIFO full for longer than the CTU limit, no abort and no
       record).
   * - S4
     - nv_mvd kept no motion of the last column of a tile, so the motion-discontinuity flags across a vertical
       tile boundary could not be formed and the edge was filtered wrongly.
     - high
     - A motion column buffer in nv_mvd, indexed by y over the picture height, holding the motion and
       reference identities of each tile's last column.
     - nv_mvd keeps a column buffer indexed by picture row; its clip tests with tiles compare every edge
       record with the reference model. A top-level tile stream with differing inter motion is not built yet.
   * - S5
     - A PPS checked against one SPS on arrival is activated later with a narrower SPS, so its explicit tile
       columns no longer fit and the CTU scan leaves the picture or never ends.
     - high
     - Every SPS-dependent PPS limit, tile geometry included, is checked when the pair is activated for a
       picture, and a failure is reported as PARAM_SET before any CTU is issued.
     - nv_hdr suite (tiles_sps_change).
   * - S6
     - A picture whose only slice header is damaged had no size, POC or RPS, and no defined concealment.
     - medium
     - Such a picture is concealed whole from the stream's active SPS and most recent DPB picture, as the
       interface specification states, and is marked damaged.
     - nv_hdr suite (lost_header); top-level test lost_header (the only slice header of the second picture
       names a PPS never received), compared with the model's whole-picture concealment.

Tiled reference path
--------------------

The reference reads were redesigned after the CTU-cycle figure was missed: nv_sao writes a tiled reference
copy of every picture and nv_inter reads it through the 32 KB 2D-tiled reference cache. One reviewer read the
requirements and the changed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 14
     - With blocks of 32x32 per list a bi-predicted 10-bit block needs 60 to 80 lines against a lock limit of
       64, so the oldest block is never admitted and nv_inter hangs. A 64x64 bi-predicted PU keeps only 13 to
       19 reads in flight.
     - high
     - Blocks of at most 32x16 luma per list, lines released as the vertical filter passes their last row, the
       oldest block always admitted and the blocks behind it capped at 128 lines less one footprint, counted
       per set too, lookup ahead of the filters.
     - nv_inter suite perf_pu64 (one 64x64 bi-predicted 10-bit PU) and perf_bi8 (a CTB of 8x8 bi-predicted
       PUs with fractional motion), each printing its cycles; assertions p_young_cap, p_young_set_cap and
       p_oldest_finds_line on the lock counts.
   * - 15
     - Tags dropped only on DPB slot reuse let a freed picture number pass to another stream's picture while
       its lines are still valid, so one stream decodes from another's tiles with no record.
     - high
     - A picture leaving every DPB sends the release of its number in the next picture-start record, nv_inter
       drops those lines and acknowledges, and nv_hdr hands the number out again only after that.
     - nv_inter suite release_reuse (a released number reused by another picture while its lines are cached:
       no stale hit); nv_hdr suite numbers_reused and numbers_new_sequence (a number is reused only after its
       acknowledgement); top-level test pic_number_reuse (two streams, a number released by one stream's
       picture taken by the other stream's next picture, both equal to ffmpeg).
   * - 16
     - A tile read answered with SLVERR stays cached as zeros, and later pictures hit it with no record and no
       damaged flag.
     - high
     - An errored fill is never marked valid, one BUS event is raised for each picture waiting on it, and that
       picture is marked damaged, so its dependants inherit the flag.
     - nv_inter suite bus_error (SLVERR on one tile read, then several pictures referencing the same tile:
       each re-reads it and raises its own event); the damaged flags of dependants through nv_hdr's
       damage_from_dpb and damage_in_flight tests.
   * - 17
     - A flipped bit turning TRAIL_R into TRAIL_N would have let a picture skip its copy and still be
       referenced, so nv_inter read memory nobody wrote.
     - high
     - Every picture gets the tiled copy, concealed CTUs included.
     - top-level test trail_n_reference (a P picture of p10_72x40 whose nal_unit_type is flipped, referenced
       later, compared with the model).

Busy of nv_resid as a register
------------------------------

To take the returned bin out of the path from nv_cabac through nv_resid into nv_ctu's parse state, nv_resid's
busy flag became the registered count of blocks taken and not finished, so it falls at the edge after a block's
last bin (Architecture, Bin interface). A reviewer who had no part in the change worked the hand-over cases
through the architecture text and the changed RTL: a header taken at the edge where nv_ctu's register slice
empties, a block taken in the cycle of the previous block's last bin, a PCM block, an abort and a reset. Busy is
now high in a superset of the cycles in which it was high before, so the two requesters still never overlap.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 18
     - Every coded block now leaves one cycle without a request at its return to nv_ctu, so an intra CTU at
       QP 22 with many coded transform blocks loses one cycle for each, and the bin rate and the CTU cycles
       could fall below their targets.
     - low
     - None in the design. The figures were measured again on the changed design.
     - ``make perf-bins`` 1.245 bins per busy cycle (target at least 1.0, 1.256 before); ``make perf-ctu``
       2,060.7 cycles per 64x64 CTU (target at most 2,300, 2,057.8 before), every picture equal to ffmpeg's.
   * - 19
     - The idle cycles between nv_resid and nv_ctu change, so limits on them in the suites would no longer
       describe the design.
     - low
     - The resid/handoff line of the known-issues list gives the new count (2 idle cycles over 30 blocks at
       the hand-over, one at each of the 31 returns).
     - nv_resid suite handoff; nv_ctu suite.

Tape-out read of the data units
-------------------------------

The designer of nv_ctu, nv_resid, nv_mvd, nv_intra, nv_itq, nv_dbf and nv_inter read their RTL against the
rules of the requirements' RTL paragraph (no loop that searches a RAM, no divide operator on signals, no
one-request-at-a-time machine where throughput is specified, control state reset, pipelined for 320 MHz) and
looked for blocks repeated across units. This read is not independent of the design. Each unit was also
synthesized alone at the slow corner (``make synth-unit``), and the stream outputs of all seven were watched for
unknown bits in one top-level run of six clean inter clips and one of seven damaged clips.

.. list-table::
   :header-rows: 1
   :widths: 4 40 28 28

   * - #
     - finding
     - action
     - test or run
   * - 20
     - The padded shadow of the K_PIC and K_SLICE beats, with its indexed part-select write, stood in nv_inter,
       nv_mvd_refs, nv_dbf_collect and nv_sao_region, and nv_ctu_param, nv_itq, nv_intra_seq and nv_resid
       captured fields of the same records bit by bit with offset probes of their own.
     - One module, nv_param_shadow, in all eight places. The old code was not wrong, so no test fails on it.
     - mvd/param_shadow against reference records; the suites of nv_ctu, nv_resid, nv_mvd, nv_inter, nv_intra,
       nv_itq, nv_dbf and nv_sao.
   * - 21
     - A list entry of a missing picture with no concealment reference took nv_hdr_dpb's ``best_slot_r``, which
       nothing writes on that path, so the same-picture compares of nv_mvd saw an unknown slot (damage stream
       d0010).
     - The entry's slot names its place in the RPS.
     - Top-level ref_missing_grey, which fails on the old code.
   * - 22
     - Such an entry's POC distance and long-term flag are read from ``pic.refs[slot]``, which holds no picture
       for it, so scaling between two different missing pictures has no defined distances.
     - Left: the picture record does not carry the missing picture's POC and marking.
     - None.
   * - 23
     - Error records raised in a dependent segment named the segment's first CTU as the slice.
     - nv_ctu_decode takes the slice record's ``slice_addr_rs``.
     - nv_ctu suite dependent_error, which fails on the old code.
   * - 24
     - nv_resid_pcm reads one PCM sample per raw request and spends 10 cycles on 8 samples.
     - Left: no clip of the CTU-cycle figure has PCM, and two 8-bit samples per request would halve the time.
     - None.
   * - 25
     - Divides and remainders: every one has a constant or a loop index as its operands. Loops over stored
       state (the 128 cache tags and young-line counts of nv_inter, the credits of nv_inter_fill, the slots of
       nv_intra_dispatch) run over registers, not RAMs. Counters left out of reset (nv_resid_out, nv_resid_pcm,
       nv_mvd_col) are loaded by a reset state machine before they are read.
     - None.
     - None.
   * - 26
     - Wide muxes: each unit alone meets 3,125 ps by the synthesis estimate of the layout, with 25 ps (nv_ctu),
       1 ps (nv_resid), 33 ps (nv_mvd), 1 ps (nv_inter), 17 ps (nv_intra), 6 ps (nv_itq) and 20 ps (nv_dbf)
       to spare. The whole build's timing is not part of this read.
     - None.
     - ``make synth-unit SYNTH_UNIT=...`` on the RTL of commit cc648e6.
   * - 27
     - nv_dbf's last segment of a row, when it carries 4 samples, sends the 4 unused sample lanes unknown.
       The synthesis lint warns that ``run_bits[run_at]`` in nv_ctu_step_cu can pass the end of the vector,
       where ``run_at`` is at most 8 by construction.
     - Left: ``count`` marks the lanes, and the index cannot pass 8.
     - The probe run above.
   * - 28
     - nv_resid tested the 18-ones limit of a coeff_abs_level_remaining prefix only on an answer of four ones,
       so a prefix whose 0 came with its 18th one went on to a later TransCoeffLevel record, and the record
       named the end of the answer rather than the 18th one (top/written_level_prefix).
     - The limit is tested on every prefix answer, and the record names the bit after the 18th one.
     - nv_resid suite prefix_error and prefix_error_18, which fail on the old code.
   * - 29
     - The same answer-end position in nv_ctu for an Exp-Golomb prefix that takes k past 16, and for an mvd x out
       of range whose sign run also holds the sign of y.
     - The record names the bit after the bin that did it.
     - nv_ctu suite qp_delta_prefix and mvd_range_x, which fail on the old code.
   * - 30
     - A CTU that followed a concealed CTU lost its above-left CTB, because only a decoded CTU read the line
       entry that becomes its successor's above-left neighbour (damage stream d0505, 71 Cb samples).
     - The intake reads that entry while it emits the concealed CTU.
     - nv_ctu suite conceal_up_left, which fails on the old code.

Independent read of the RTL changes since 10f1cd9
-------------------------------------------------

A reviewer who wrote none of it read the RTL changes between 10f1cd9 and 52a901d (``git diff 10f1cd9 52a901d --
rtl/``, 79 files) for functional slips, timing hazards and the house style. The read was not complete, and the
table names only what was read.

Read in full: nv_sao_burst and nv_sao_wr_arb as they now stand, nv_sao_write's command and split logic,
nv_sao_copy's band fill and burst emission, the third lane stage of nv_sao_region (39bd402), nv_sao's watermark,
completion and motion-field command logic, nv_param_shadow and its use in nv_mvd_refs, nv_sao_region, nv_itq,
nv_intra_seq, nv_inter and nv_dbf_collect (356e027, 38d728b), nv_axi's lost-event count and its path into
ERR_DROPPED (f3baa28), the function rewrites of nv_axi (2c8d69d), the projection by additions in nv_intra_ref
(4588799), the walk copies of nv_inter_cache (5639c11), the bank word of nv_inter_pkg (0fcd056), the stream order
assertions of nv_vdec (7430340), the changes of nv_hdr_dpb (154274c, 40af9d3, 0df28ee), the new nv_hdr_err, the
pitch check in nv_hdr_act and nv_hdr_sps and the PPS range extension parse against the syntax of the standard
(6667073), the reader request merge in nv_hdr_parse and nv_hdr_ps (88c67df), and the error positions of nv_ctu and
nv_resid (f3c44b1, c12048d, 22a04f4).

Skimmed, by a diff that ignores white space: the formatting and comment commits of nv_bsdma, nv_cabac, nv_ctl,
nv_fifo, nv_skid and nv_sao_align (12d2791, a884a24, ca7e77b, 9da7fbc, 220ceb2), and the prediction-block changes
of nv_ctu_step_cu (343094e, e92f878, 323ddf0, e814e31). The packed field-reader types in the nv_hdr parameter-set,
VUI, HRD, PTL and scaling parsers (28b5a35) were compared with the old code line by line after the reader's port
names were mapped to the new structure fields: only declarations, port connections and whole-structure assignments
differ, and no element check changed. Not read: nv_hdr_ctl's diff apart from its fault registers, the restructured
body of nv_sao.sv apart from the parts named above, and the move of the picture and slice records into nv_pkg for
nv_ctu (fba770e, whose nv_dbf part was read).

No functional defect was shown. Two guards were added to the nv_hdr unit testbench as bound assertions
(dv/hdr/hdr_fault_check.sv), and the nv_hdr suite, run as ``make test-hdr`` runs it, passed all 94 tests with
them on the RTL of 52a901d. A third, bound into nv_sao from dv/sao/sao_wm_check.sv, checks that neither
watermark falls while the picture stays in nv_sao, and the nv_sao suite passed all 27 tests with it.

.. list-table::
   :header-rows: 1
   :widths: 4 16 46 34

   * - #
     - file
     - finding
     - test, run or reason
   * - 31
     - rtl/hdr/nv_hdr_err.sv
     - A fault of the field reader or a parser is registered for one cycle and acted on only if nv_hdr_ctl stands
       in H_NAL_HDR, H_PS or H_SLICE in that cycle. Otherwise the register is overwritten and the fault is lost
       without a record or an abort. Nothing in the RTL asserts that it cannot happen.
     - Bound assertion p_fault_acted_on in the nv_hdr testbench. It holds over the 94 tests of the nv_hdr suite
       (an inverted copy fires in truncated_header, so the faults are reached). Not shown.
   * - 32
     - rtl/hdr/nv_hdr_ps.sv
     - In V_WAIT and P_WAIT a parser's done now moves the state on (PS_FINISH, P_STAGE) even when a fault comes
       in the same cycle, where the fault took priority before. The child parsers raise done and fail in
       different states today, so the order matters only if a later change lets them meet.
     - Bound assertion p_done_alone in the nv_hdr testbench, which holds over the nv_hdr suite. Not shown.
   * - 33
     - rtl/intra/nv_intra_seq.sv, rtl/resid/nv_resid.sv
     - The fields read from the shadow keep their register names (``width_r``, ``log2_ctb_r``,
       ``ts_enabled_r``, ``pcm_luma_r`` and others) although they are now continuous assignments, against the
       house rule that ``_r`` names a register.
     - Style, shown by reading; no test applies.
   * - 34
     - rtl/common/nv_param_shadow.sv
     - The shadow's beats have no reset, so nv_intra_seq's width, height and CTB size and nv_itq's bit depths
       are unknown until the first K_PIC beats, where they were reset before. The commit argues that no unit
       reads them before a picture's beats, which agrees with the read but is not checked by an assertion.
     - The suites' random_state tests of nv_intra and nv_itq, which start the unit's registers at random values,
       pass on 52a901d (the command of ``make test-intra`` and ``make test-itq``, with ONLY=random_state). Not
       shown.
   * - 35
     - rtl/top/nv_vdec.sv
     - The stream order assertions name signals inside nv_sao, nv_inter_cache's fill and nv_mvd's collocated
       reader by hierarchical path, so a rename inside one of those units breaks the top-level simulation
       build, though not synthesis.
     - Style and upkeep; no test applies.
   * - 36
     - rtl/inter/nv_inter_cache.sv
     - The first tile row's product (pitch by ``ty0``, 25 bits) is still a multiply in one cycle, now from
       registers. A 16x16 multiply takes about 1.5 ns at the slow corner, so it should fit the 3,125 ps
       period from registers.
     - ``make synth-unit SYNTH_UNIT=inter`` on 52a901d: slack +47 ps, latest path from ``u_cache.walk_r`` to
       ``u_cache.row_addr_r``. The product is not among the 200 latest paths of the report. No hazard.
   * - 37
     - rtl/sao/nv_sao.sv
     - The output and motion-field writers form their addresses with a multiply of a row by the pitch in the
       command's cycle (``out_beat.y * pitch``, ``mf_y16 * mf_pitch``). Both were there at 10f1cd9, so they are
       outside this diff, but nv_sao has held the large build's latest path (Synthesis).
     - ``make synth-unit SYNTH_UNIT=sao`` on 52a901d: slack +76 ps, and the unit's latest path is this one, from
       the motion-field descriptor FIFO's read pointer through the address arithmetic (28 full adders) and the
       4 KB split into ``u_mf_write.req_second_r``. It meets alone, with the least margin of the unit.
   * - 38
     - rtl/resid/nv_resid_step_level.sv
     - The remaining-level prefix record now subtracts the answer's bin count and adds the prefix remainder
       behind the bin position from nv_cabac, in the cycle of the answer.
     - ``make synth-unit SYNTH_UNIT=resid`` on 52a901d: slack +16 ps, latest path from ``u_parse.parse_r`` to
       ``pending_r``, not through the new adders. No hazard.
   * - 39
     - rtl/cabac/nv_cabac_engine.sv and assertions in several units
     - The formatter put the arguments of ``regular_loop`` two to a line and split ``$stable( )`` calls of
       many assertions over three lines. The first is against one port per line, the second is only hard to
       read.
     - Style; no test applies.
   * - 40
     - rtl/hdr/nv_hdr_ctl.sv, nv_hdr_ps.sv, nv_hdr_parse.sv
     - The faults and slice requests registered ahead of nv_hdr_ctl's state take one cycle more per NAL unit
       and per fault. The change was timed on nv_hdr alone, and its commit says that the whole design was not.
     - ``make synth-unit SYNTH_UNIT=hdr`` on 52a901d: slack +72 ps, latest path from the port ``i_hring`` to
       ``u_parse.u_slice.state_r``. The whole design was not synthesized in this review.
   * - 41
     - rtl/sao/nv_sao_burst.sv, nv_sao_wr_arb.sv, rtl/axi/nv_axi.sv, rtl/intra/nv_intra_ref.sv,
       rtl/inter/nv_inter_cache.sv, rtl/hdr/nv_hdr_dpb.sv
     - No slip found. Checked cases: a request held back until its burst's data is complete, marks with equal
       counts and counter wrap, a held grant of the arbiter, lost events of all three sources in one cycle
       (2 bits), the stepped products against k x invAngle + 128, the walk copies reloaded at each list and
       plane, and the damage of the lists read from the live DPB (the mark and the end of a reference's flight
       land at the same edge).
     - Reading only, and for the writers' marks the bound assertion p_wm_rises over the nv_sao suite (an
       inverted copy fires in write_ctb16_8bit).

Independent read of the RTL changes since 81edda4
-------------------------------------------------

A reviewer who wrote none of it read the whole RTL diff between 81edda4 and 0879e53 (``git diff 81edda4 0879e53
-- rtl/``) with the code around each hunk, against the requirements and the sections of the specification on the
job limit, the error manager, the completion and error records, concealment and generated pictures, and the kill
rules of nv_hdr, nv_ctu and nv_resid. nv_bsdma, nv_sao, nv_inter, nv_cabac, nv_ctl_sup and nv_hdr_bits were not
read. Two throwaway testbenches, kept out of the repository, drove nv_intra_queue (64 entries, 200,000 cycles of
random traffic, every record out in order) and nv_ctl_err (14 sources and 3 lost-event inputs for 300,000 cycles,
checking that no event of a job is still uncounted once the job's busy flag falls).

.. list-table::
   :header-rows: 1
   :widths: 4 16 46 34

   * - #
     - file
     - finding
     - test, run or reason
   * - 42
     - rtl/ctl/nv_ctl_err.sv, rtl/ctl/nv_ctl_jobs.sv
     - A record takes its POC from the job slot when it is built, not when its event was raised. An event
       raised just before the header derives the POC (a PPS range error, say), which waits in the error
       manager's queues behind some twenty events of other streams, is built after the POC has arrived and
       carries it where the register map gives 0. The same holds for a record raised just before a whole
       concealed picture's pic_info.
     - Shown by reading a case, not by a test. Listed in the README's known issues; the fix is to read the
       slot's POC when the event enters its source queue and carry it with the event.
   * - 43
     - rtl/hdr/nv_hdr_hrd.sv
     - The new enum ``cpb_element_e`` names its values ``RATE``, ``SIZE``, ``SIZE_DU`` and ``RATE_DU`` without
       the prefix that the module's other enums carry.
     - Style; no test applies. Left, since nv_hdr was laid out on this RTL.
   * - 44
     - rtl/ctl/nv_ctl_jobs.sv
     - ``err_sum`` is declared 17 bits wide by a literal rather than from the width of the count it extends.
     - Style; no test applies. Left, since nv_ctl was laid out on this RTL.
   * - 45
     - rtl/hdr/nv_hdr_vps.sv, nv_hdr_slice_tail.sv
     - Elements that were read as one field are now read one a cycle, so a damaged VPS with 1,024 layer sets
       and vps_max_layer_id 62 takes about 64,000 cycles, and a slice header extension of 256 bytes 256 cycles.
     - Performance only, within the job limit's default. No test applies.
   * - 46
     - rtl/ctl, rtl/axi, rtl/hdr/nv_hdr_ctl.sv, rtl/ctu, rtl/resid, rtl/hdr/nv_hdr_dpb.sv, rtl/intra
     - No slip found in the per-slot in-flight flags of nv_axi and nv_ctl_err, the completion hold of
       nv_ctl_jobs, the reset gating of nv_ctl_regs, nv_intra_queue's bypass, read-ahead and pointers, the kill
       flags of nv_hdr and nv_ctu and their clearing at the next take of the slot, nv_ctu's record of a segment
       after a gap, the generated pictures of nv_hdr_dpb, and the element counts of the split readers against
       the syntax tables.
     - Reading, and the two throwaway testbenches above.

Independent read of the NumPicTotalCurr check of BLA and CRA pictures
---------------------------------------------------------------------

A reviewer who wrote none of it read the change that makes a BLA or CRA picture whose RPS has an entry used by
the picture give SYNTAX_RANGE at short_term_ref_pic_set_sps_flag (``git show ab1f3fb f924099``), with the code
around each hunk. Read in full: nv_hdr_seq and nv_hdr_err as they now stand, and the count of the slice header
record from its sources (curr_count of nv_hdr_slice, num_curr of nv_hdr_slice_tail, the sets of nv_hdr_strps
from the slice header, from the SPS by index and by inter RPS prediction, and the entries of nv_hdr_lt). Read in
part: nv_hdr_ctl's states H_SLICE, H_ACT, H_SEGMENT and H_PICTURE with its kill, concealment and abort handling
and its record output, the slice states of nv_hdr_slice up to SH_TAIL, the field reader's fault outputs, the RPS
walk of nv_hdr_rps and the marking and count of nv_hdr_dpb. The reading was against the Errors section of the
interface specification with its tables of slice segment header checks, the error record of the register map
and the Errors section of the nv_hdr unit document. The rest of nv_hdr, the units that give the record its POC
downstream, and the reference model beyond its NumPicTotalCurr and long-term parse were not read.

``make lint`` and ``make elab`` passed on f924099, and so did the 110 tests of the nv_hdr suite
(``make test-hdr``), none of which raises the new record. Throwaway streams, kept out of the repository, were made
with the suite's stream generator and played through the nv_hdr testbench. They hold a CRA picture with a used
entry from an SPS set chosen by index, from a slice header set, from inter RPS prediction, from a long-term entry
of the slice header and from a long-term candidate of the SPS, the inter RPS prediction and the SPS candidate again
with every entry unused, a BLA picture, a CRA picture that starts the stream and one after an end of sequence, a
CRA picture of three segments (one of them dependent), and an IDR picture after a P picture. Each gave the records
of the specification, the new one at bit 30 with detail 80, slice and CTU address 0 and the NAL offset of its
segment, followed by REF_MISSING where the DPB holds no picture, and every picture was decoded. p_irap_refs_alone
and p_irap_count_agrees held in these runs, and inverted copies of both fired in the first stream. The reference
model was run on four of these streams and on the three of findings 50 and 51.

.. list-table::
   :header-rows: 1
   :widths: 4 16 46 34

   * - #
     - file
     - finding
     - test, run or reason
   * - 47
     - rtl/hdr/nv_hdr_seq.sv, nv_hdr_err.sv
     - No slip found in the check. Its count is the first segment's own in every path, because a BLA or CRA
       header always reaches short_term_ref_pic_set_sps_flag, nv_hdr_strps clears or reloads the whole set,
       nv_hdr_lt is cleared at the POC, and nv_hdr_slice_tail takes the count after both. The event comes in
       the H_SLICE cycle that hands the segment over, where no other event of nv_hdr_err can be raised. A first
       segment is never refused by the segment order or collocated checks, a killed job's record is dropped as
       every other, and the concealment mode sends no segment.
     - Reading, the throwaway streams above and the two assertions.
   * - 48
     - dv/hdr, dv/top
     - No test exercises the check. The nv_hdr suite has no BLA or CRA picture with a used entry, no byte edit of
       the top-level suite reaches it, and the test plan does not name it among the constraints of the slice
       segment header.
     - Shown by the suite's logs, which hold no record with detail 80. Mended: the nv_hdr suite's tests of BLA
       and CRA pictures with a current reference, and the top-level tests on the writer's streams of such
       pictures (test plan, BLA and CRA pictures with a current reference).
   * - 49
     - dv/model/params.cpp
     - The reference model counts NumPicTotalCurr but does not check it in a BLA or CRA picture. Every
       comparison of records with the model (err_fifo_damage, the damage campaign's first records) therefore
       differs from the RTL on a header that breaks the rule.
     - Shown: the model gives no record for the CRA picture of the first throwaway stream and only REF_MISSING
       for the BLA picture. Mended: the model records SYNTAX_RANGE at sh.rps_bit when it starts the picture,
       without refusal and ahead of the picture's REF_MISSING records.
   * - 50
     - Interface specification, Errors
     - The check is made when nv_hdr_seq takes the segment, so a first segment whose header fails after the RPS
       gives only the later fault. The specification checks elements in syntax order, places this check at
       short_term_ref_pic_set_sps_flag and does not refuse the segment for it, so a reader expects both
       records.
     - Shown: a CRA picture with a used entry and slice_qp_delta 40 gives SYNTAX_RANGE at bit 33 (detail 86)
       alone, where bit 30 and then bit 33 are expected. Mended in the specification, which now says that the
       check is made, like REF_MISSING, once the header has passed its other checks. The model does the same.
   * - 51
     - rtl/hdr/nv_hdr_lt.sv
     - Outside this change. num_long_term_sps is kept in 4 bits and refused above 16 at its own element. A value
       of 16 is read as 0, so the lt_idx_sps entries are parsed as the elements that follow, and 17 to 32 are
       recorded at num_long_term_sps. The specification allows up to num_long_term_ref_pics_sps there and
       records the sum at num_long_term_pics.
     - Shown: with sps_max_dec_pic_buffering_minus1 15 and 17 SPS candidates, num_long_term_sps 16 gives
       SYNTAX_RANGE at five_minus_max_num_merge_cand (bit 43, detail 98), and 17 with 18 candidates gives it at
       num_long_term_sps (bit 32, detail 33). The model records both at num_long_term_pics (bit 41). The fix is
       a 6-bit count, refused at its element only above num_long_term_ref_pics_sps. Not mended with this
       change, and listed in the README's known issues.
   * - 52
     - rtl/hdr/nv_hdr_slice.sv
     - An IDR header does not run nv_hdr_strps, so its num_curr is the count of the previous header. Nothing reads
       it for an IDR picture today, and nv_hdr_seq leaves IDR pictures out of the check for this reason.
     - Reading. Left, since nothing reads the count of an IDR picture. A count forced to 0 for an IDR picture
       would make the record right and the exclusion unnecessary.
   * - 53
     - Interface specification, Errors, and nv_hdr unit document, Errors
     - The nv_hdr unit document gives the record's position and the decoded picture twice, in the paragraph on
       the event and again in the table of classes. Its sentence that a fault ends the NAL unit, and the
       interface specification's sentence that a slice segment whose header fails is not decoded, are not
       qualified for this record or for REF_MISSING.
     - Documents only; no test applies. Mended: the table of classes names the check only, and both sentences
       now except the picture-setup records.
   * - 54
     - rtl/hdr/nv_hdr_seq.sv, nv_hdr_err.sv, nv_hdr_ctl.sv, nv_hdr.sv
     - The signal and constant names (``irap_refs``, ``IRAP_REFS``) speak of IRAP pictures, while IDR pictures
       are left out. The comment above the check restates the standard's rule and joins two facts with a
       semicolon. Detail 80 is written as a literal rather than taken from the slice state of the flag.
     - Style; no test applies. The names are now ``bla_cra_refs`` and ``BLA_CRA_REFS`` and the comment is a
       label. The detail stays a literal, as the module's other details are.
   * - 55
     - rtl/hdr/nv_hdr_seq.sv, nv_hdr_err.sv
     - The event is formed from registers (the slice state and registered requests of nv_hdr_ctl, sh_first_r,
       num_curr_r and the NAL unit type) in a few gates and feeds the record registers and the select of the bit
       position.
     - ``make synth-unit SYNTH_UNIT=hdr`` on f924099: slack +19 ps, latest path from ``u_pics.u_walk.loop_r`` to
       ``u_pics.u_dpb.missing_poc_r``. No endpoint of the record is among the 200 latest. No hazard.
