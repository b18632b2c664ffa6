Top-level test plan
===================

The top-level testbench drives ``nv_vdec`` only through its ports. Expected values come from the interface
specification and the register map, from ffmpeg's decoded pictures and, once its dumps exist, from the reference
model. The testbench is module based and written in SystemVerilog tasks. It builds in the simulator and in
Verilator from the same sources.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - tb_nv_vdec
     - clock, reset, the design in either build (parameters of the testbench top), the bus-functional models,
       the cycle watchdog, port checks during reset, and every test as a task selected by ``+test=``
   * - tb_axi_mem
     - AXI4 memory model with protocol and write-window checks
   * - tb_axil_host
     - AXI4-Lite host: read, write, write with a chosen strobe, and a read and a write presented together
   * - tb_job_queue
     - job-queue driver: clips, access units, descriptors, job records, completion and error records, output
       order, cropping, the output YUV file and the comparison with ffmpeg
   * - tb_nv_pkg
     - register offsets, record layouts and their decoding, the memory address plan

Every test prints ``TEST PASSED`` or ``TEST FAILED`` and raises ``$error`` for each mismatch. The watchdog
fails a test that runs past ``+max_cycles`` (400,000 cycles unless the suite line sets it). Seeds are fixed in
the suite files.

Memory model
~~~~~~~~~~~~

The memory is sparse, stored as 32-byte beats, and reads as zero where nothing was written. Tasks load a file or
a byte array and read bytes back.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Behaviour
     - Rule
   * - read latency
     - drawn per read, uniform in 50 to 400 cycles (``+mem_latency_min``, ``+mem_latency_max``)
   * - read order
     - reads of one ID return in issue order; among IDs whose oldest read is due, one is drawn at random
   * - read interleaving
     - whole bursts by default; ``+mem_interleave`` interleaves beats of different IDs
   * - backpressure
     - AWREADY, WREADY and ARREADY low, and RVALID and BVALID withheld, in 20 % of cycles each
       (``+mem_backpressure``)
   * - write responses
     - 10 to 60 cycles after the last data beat, in order per ID (``+mem_bresp_min``, ``+mem_bresp_max``)
   * - error injection
     - address ranges answer SLVERR or DECERR on reads, writes or both; a range can also hold reads forever. A
       range can instead answer only the first N bursts of an ID range that touch it, and counts them
   * - reset
     - drops every read and write in flight, keeps the memory contents

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Fails when
   * - burst form
     - burst is not INCR, size is not 32 bytes, a burst has more than 16 beats, the address is not beat
       aligned, or cache and prot differ from 4'b0011 and 3'b000
   * - 4 KB boundary
     - a read or write burst crosses a 4 KB boundary
   * - WLAST
     - WLAST is missing on the last beat or set on another
   * - write data after its address
     - WVALID stays low for more than 4 cycles while an accepted write address still owes data (the
       master issues AW only once all its data is buffered)
   * - write windows
     - a strobed byte falls outside every buffer of the jobs in flight (luma, chroma and the tiled reference copy
       on ID 0, motion field on ID 1, the stream context areas on ID 2)
   * - reference reads
     - with ``+check_ref_reads``, a read on IDs 8 to 15 overlaps the NV12 or P010 output buffer of any job so far
       (the decoder must read references from the tiled copy)
   * - read IDs and credits
     - more reads in flight on an ID than its share (8 on ID 0, 4 on IDs 1 and 2, 6 on IDs 8 to 15, none on
       IDs 3 to 7), or more than 64 in all
   * - stability
     - a stalled AR, AW or W changes or drops, or RREADY is low while read data is offered
   * - reset
     - ARVALID, AWVALID or WVALID is high in the second or a later cycle of reset

The motion-field window of a job is the size that the picture and motion-field formats give for its largest
picture: 64 x ceil(W / 64) bytes for each of ceil(H / 16) rows.

Host and job queue
~~~~~~~~~~~~~~~~~~

The driver splits a clip into access units (H.265 section 7.4.2.4.4) and makes one job of each. It copies the
bytes into one or more bitstream buffers (``+split=N`` cuts each access unit at random points, ``+unaligned``
starts every buffer at an odd byte address), builds the descriptor chain, and reads the chain back to check it
before the commit. The first job of a clip carries NEW_SEQUENCE. Each picture gets its own luma, chroma and
motion-field buffers, sized from the clip's picture rounded up to whole 64x64 blocks, and their windows are
handed to the memory model until the job completes. Every stream's context area is set through CTX_BASE and is
a window for parameter-set writes.

Each job also gets a tiled reference copy of 8 x pitch x ceil(H / 8) bytes of luma and 8 x pitch x
ceil(H / 16) bytes of CbCr for its largest height H, 4 KB aligned, named in JOB_W11 to JOB_W14. The driver writes
all 16 words, or JOB_W0 to JOB_W11 only with ``+short_job_record``. A
clip may come with ``NAME.jobs`` beside it, one byte range per line, which then replaces the access-unit split, as
a host does that knows its access units from the container. In an interleaved run a clip that shares its stream
with an earlier clip of the list starts after that clip's last commit, so its NEW_SEQUENCE job arrives in the
middle of the other streams' runs.

Records are collected by polling STATUS, or after o_irq with ``+irq`` (IRQ_STATUS is then cleared by W1C). Each
completion must carry the tag and stream of the oldest job in flight and the status the test expects. Decoded
pictures enter a model of the output process of H.265 section C.5.2 driven only by the completion record
(release mask, IRAP, NoOutputOfPriorPicsFlag, sps_max_num_reorder_pics, sps_max_dec_pic_buffering_minus1 and
the latency limit). A bumped picture is read from memory (NV12, or P010 with the value in the upper 10 bits and
the lower 6 bits zero), cropped by the conformance window, appended to ``build/top/out/<clip>.yuv`` and compared
byte for byte with ffmpeg's picture of the same output index. The clip ends with every remaining picture
bumped, and the picture count must equal ffmpeg's. RASL pictures of a CRA or BLA picture that starts the clip
must complete as skipped (H.265 section 8.1.3), and every other access unit as decoded.

At each decoded completion the memory model's record of sample writes must show every byte of the coded picture
(the display size plus the conformance window) written exactly once, which is how the top level sees that each
CTU is written once, decoded or concealed.

The memory model also keeps every burst that enters a job's tiled reference copy, with its strobes. At each
decoded completion each of these bursts must hold exactly the rows of one area that lie in one tile row (the
band of the nv_sao unit document, section Writes), and together they must write every byte of the coded picture
in both planes once and no byte outside it. A band cut in two leaves the same bytes in memory, so no picture
comparison sees it. The testbench does not read the SPS and takes the bands of whichever CTB size of 16, 32 or 64
gives the fewest faults, so a copy cut into the bands of another of these sizes would pass. A decode test that
completes pictures but checks no copy burst fails, and the recovery tests check the copy of every picture they
find written.

In damage tests (``+damage=truncate`` or ``+damage=flip`` on access unit ``+damage_unit``) the chosen access
unit is cut in the middle of its slice data, or one bit three quarters into it is flipped. A picture whose
completion is not marked damaged must still match ffmpeg's picture of the clean clip. The errors that each
completion counts must equal the records carrying its tag (with ERR_DROPPED at 0), a completion with concealed
CTUs must be marked damaged, and a truncated access unit must complete damaged, with at least one error and one
concealed CTU.

ffmpeg's pictures are made at test time by ``make top-refs`` into ``build/top/ref`` (``ffmpeg -i clip.hevc
-fps_mode passthrough -f rawvideo -pix_fmt yuv420p`` or ``yuv420p10le``), with the picture size and count. A
clip that ffmpeg refuses (luma and chroma bit depths that differ) gets no reference there.

The clips named in ``dv/top/model_pictures`` are compared with the model's pictures instead: the streams where
ffmpeg departs from the standard in SAO (the reference model's document gives each case and its clause) and the
stream that ffmpeg refuses. ``make top-model-pictures`` copies the model's output of each into
``build/top/model_pictures`` with an ``.info`` file, whose geometry comes from ffmpeg's ``.info`` where ffmpeg
reads the stream and otherwise from the model's ``pictures.txt``.

Reference model
~~~~~~~~~~~~~~~

``make top-model-refs`` runs the reference model on every clip and on the damaged clips into
``build/top/model/<clip>``, with the job buffers of the testbench (the coded size of the clip, or of the clean
clip it was made from, rounded up to whole 64x64 blocks) as ``--largest``. With ``+model=DIR`` the driver reads the model's ``pictures.txt`` and
``errors.txt`` for each clip and checks:

* each decoded completion, in decode order, against the model's picture of the same index: POC, damaged flag,
  concealed CTU count and PicOutputFlag, and the count of decoded pictures;
* the error records of the clip's jobs against the model's errors as two sets, matched on class, POC, slice
  segment address, CTU address, NAL unit offset (the job's offset plus the access unit's place in the clip) and
  bit offset, so a record the model does not raise and an error the design misses both fail.

Two options tighten these checks for a stream whose records all come from one unit. With ``+record_source=N``
every record matched to the model's must carry source unit N, and the matched records must arrive in the model's
order, which one unit keeps. With ``+compare_all`` an output picture that is not compared with the reference
fails the test, such as a picture marked damaged when the reference pictures are ffmpeg's. Each option was made
to fail once on purpose: a copy of the model's records of ``writer_cut_pps`` with its first two records swapped,
bla_curr with ``+record_source=3``, and ``intra8_64x64_truncate1`` with the model's pictures as reference but
without ``+refs_model``.

The damaged clips are made by ``dv/top/damage_clip.py`` from clean ones (``intra8_64x64`` truncated in access
unit 1, ``intra8_200x120`` with a bit flipped in unit 1, ``p8_200x120`` truncated in unit 2,
``b8_hier_200x120`` with a bit flipped in unit 3). Their pictures are compared with the model's output
(``+refs_model``), concealed pictures included. The detail byte of a record is not compared, because the model
does not give it, and the source unit is compared only where a test names it with ``+record_source``.

Front-end streams
~~~~~~~~~~~~~~~~~

With ``+check_streams`` (and ``+model=DIR`` and a single clip) ``dv/tb/tb_front_end_check.sv``, bound into
``nv_vdec``, compares the records that cross the internal streams with the model's dumps of the clip, in order
and field by field, and fails at the first difference with the stream, the record count, the POC, the CTU and the
field. Every single-clip decode test of the full suite sets it.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Stream
     - Dump
     - Compared
   * - cu
     - ``cu.txt``
     - ``ctu_info_t`` and every ``cu_pu_t``
   * - tu (nv_resid to nv_itq)
     - ``tu.txt``
     - TU headers, coefficient groups and PCM rows
   * - pred
     - ``pred.txt``
     - ``pred_cu_t`` and ``pred_tu_t``; chroma_mode of an inter, skipped or PCM CU is not compared, because no mode is
       defined there
   * - lf
     - ``lf.txt``
     - ``sao_param_t``, ``lf_cu_t`` and ``lf_tu_t``
   * - mv
     - ``mv.txt``
     - ``mv_pu_t`` without the DPB slot of each reference, which the model replaces by the POC
   * - mf
     - ``mf.txt``
     - ``mf_entry_t``
   * - motion_edge
     - ``edges.txt``
     - the four 128-bit flag beats of each CTU
   * - error events
     - ``errors.txt``
     - class, slice address, CTU address and bit offset of each event on the units' error ports, in the order
       raised (the NAL unit offset of an event counts from its job, and the completion records are compared with
       the job's offset added, as above)

The job field of ``ctu_info_t`` is not compared, and neither are the parameter beats (K_PIC, K_SLICE, K_AUX)
that the dumps do not hold. CTU ends, aborts and picture ends are compared by kind. The records of a CTU are held
until its end, and those of an aborted CTU are not compared, because every unit drops them and the design may
send more of them before it finds the error than the model dumps. Records left in a dump when the simulation ends
fail the test. The tu_cmd, resid, ipred, recon and dbk streams are not checked.

The check was run on the writer streams compared with the model or added with it (17), writer_tiles_uniform,
writer_tiles_explicit, writer_inter_b, writer_weighted, intra8_64x64, b8_amp, b8_slices, b8_wpp_ctu16 and the damaged clips
intra8_64x64_truncate1, intra8_200x120_flip1, p8_200x120_truncate2 and b8_hier_200x120_flip3. Every stream
was equal to the model's dumps up to the first concealed CTU. At concealed CTUs the check fails on the
differences listed in the known issues, two of which lie in the model's dumps. The other tests of the full suite
have not been run with it.

Readers' watermark
~~~~~~~~~~~~~~~~~~

``dv/top/nv_vdec_wm_check.sv`` is bound into ``nv_vdec`` in every top-level test. It follows each job slot from its
start at nv_hdr to nv_sao's pic_done, and asserts at every tile read that nv_inter issues and every collocated
motion read that nv_mvd issues for a reference in flight that the reference's picture is finished, or that the
watermark names it and its rows reach the rows read (``sample_rows`` for tiles, ``mf_rows`` for motion). A reader's
go-ahead on an inactive watermark, or on one that names the reading picture, therefore fails the test when the
reference has not yet been finished by nv_sao. A reference whose slot was started again after the reading picture
is taken as finished, because a slot is reused only after its job completed. The rows read are the reader's own
figures (the miss's ``rows_needed`` and the fetch's ``rows_needed_r``), so an error in that arithmetic is left to
the unit tests.

nv_vdec carries two more assertions of its own, from the same job starts and pic_done. Pictures must enter nv_sao
in the order their jobs started, and a read of a reference in flight that goes ahead while ``wm`` names another
picture, or no picture, must find the reference finished. These run in every top-level test.

``make wm-check-faults`` shows that the assertion can fail. The faults below are deliberate test bugs, each
applied to a copy of the sources under the build folder and never to the design, and each must end the decode of
b8_wpp_ctu16 with the assertion's message. Both leave every picture of that decode equal to ffmpeg's, so only
the assertion sees them.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Fault
     - File
     - Change
   * - sao_wm_silent
     - nv_sao.sv
     - ``wm.active`` never set, as if a picture's parameters reached nv_sao after the next picture's blocks
   * - inter_rows
     - nv_inter_fill.sv
     - a tile of the named reference is read without its rows below ``sample_rows``

sao_wm_silent fails the check at reads of both nv_inter and nv_mvd. Two faults in nv_mvd's own waits were not
caught and are not in the table: reading the named picture without its rows below ``mf_rows`` (tried on
b8_wpp_ctu16 and b10_sao_tmvp), and reading while the watermark names a third job (tried on b8_wpp_ctu16). In
those decodes no collocated fetch met either wait, so neither fault changed a read. nv_mvd writes each
picture's motion field ahead of its samples, which is the likely reason, but this has not been traced. The nv_mvd
unit tests col_wm_error and col_third cover the two waits.

Tests
-----

``make test-top`` runs ``dv/top/suite`` (the CI subset) and ``make test-top-full`` runs ``dv/top/full/suite``,
one decode test per clip of ``dv/tests/cases`` plus multi-stream and split-buffer runs. The full suite is
written by ``dv/top/make_full_suite.sh`` and is regenerated when clips are added. Tests named ``small_``
use the small build (4 streams, 1920x1088, 8 bits).
The recovery tests (``count_*``, ``limit_kill_*``, ``bus_damage_*``) take their streams from ``build/top/recovery``,
where ``make test-top`` writes the writer's ``pcm_idr`` and ``pcm_segments`` streams beside the clips of
``dv/tests/cases/recovery`` and ffmpeg's pictures of each. They commit and collect their own jobs, so an access
unit can be repeated, killed or damaged on purpose, and every job carries a tag of its own.
``make gate-top`` runs regs on the synthesized netlist of each build, with every register starting unknown
and every control output required to be known after reset (Layout, section Gate-level test).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Checks
   * - regs
     - reset value of every register; RW registers hold two patterns and read back only the named bits (JOB_W,
       CTX_BASE_LO and the limits hold 32 bits); RO registers ignore writes; W1C of an idle IRQ_STATUS reads 0;
       WO registers read 0 and a pop of an empty FIFO changes nothing; ENABLE with an empty queue leaves STATUS
       and PERF_CYCLES at 0; a 64-bit counter reads back through the LO-latches-HI rule; WSTRB 4'b0001 writes
       the whole word
   * - unmapped
     - SLVERR and read data 0 on holes of the map (including CTX_BASE above the streams of the build); writes to
       them change no register
   * - same_cycle
     - a read and a write of one register taken in one cycle return the value before the write, for three
       registers; a read of ID beside an unmapped write
   * - queue_full
     - with ENABLE clear, 16 commits fill the queue (STATUS count, queue full); the 17th is refused (STATUS[25],
       IRQ bit 3, count unchanged); after ENABLE the 16 complete in commit order, each with a BUS record for its
       descriptor DECERR, the refused tag never appears, and the next accepted commit clears STATUS[25]
   * - irq
     - COMPLETION and ERROR set with IRQ_ENABLE clear and o_irq low; enabling COMPLETION raises o_irq; a write of
       zeros clears nothing; W1C clears one bit at a time and o_irq follows; COMMIT_REFUSED raises o_irq when
       enabled and clearing IRQ_ENABLE drops it
   * - err_fifo_full
     - 80 descriptor-DECERR jobs with no error popped: 64 records held, ERR_DROPPED equals the errors counted in
       the completion records less 64, ERROR_DROPPED set, the held records are the oldest, in job order, each
       job's first record is BUS, ERR_W0 valid clears when empty, and ERR_DROPPED takes a written value
   * - params_only
     - a job of VPS, SPS and PPS only completes with no picture and no error record; a 200x120 access unit in
       buffers of 64x64 gives an UNSUPPORTED record and no write outside the buffers
   * - job_limit
     - JOB_LIMIT of 1,500 cycles on a 200x120 intra picture: a WATCHDOG record from the job limit (source 12),
       IRQ bit 4, status aborted, completion within the limit plus 20,000 cycles
   * - reset_traffic
     - reset alone while a clip is being fetched; valid outputs low during reset; in the first cycle after it an
       ID read and a JOB_COMMIT are taken together and answered; the all-zero job record is queued, registers
       are at reset, and the job runs once enabled (its descriptor at address 0 points at DECERR data)
   * - random_init
     - the design starts from a random state (two-state random, seed 10), then every reset value and the
       reset_traffic sequence
   * - small_unsupported
     - a Main 10 clip on the small build gives an UNSUPPORTED record and no picture
   * - decode_*
     - the clip decodes with every picture equal to ffmpeg's after cropping, every completion clean (decoded, not
       damaged, no errors, no concealed CTU), no error record, and the output order from the records
   * - decode_split
     - decode with four buffers per access unit at odd addresses, interleaved read data and the interrupt path
   * - damage_model and the damaged clips of the full suite
     - pictures, completions and error records of a damaged clip equal to the model's
   * - streams_16, small_streams_4
     - clips on all streams of the build, jobs interleaved round robin, each stream's pictures equal to ffmpeg's
   * - damage_truncate, damage_flip_intra, damage_truncate_p8
     - damaged access units as described above; every job completes, undamaged pictures match ffmpeg. In
       damage_truncate_p8 the P pictures after the cut predict from it, so the completions and error records are
       checked against the model's decode of the same cut (``+damage_model``), the pictures it marks damaged
       against its pictures and the others against ffmpeg's
   * - streams_16_isolation, small_streams_4_isolation
     - 17 clips on the 16 streams of the large build and 5 clips on the 4 of the small one, interleaved a picture
       at a time. One clip is damaged (``intra8_64x64_truncate1``), every clip uses parameter sets of the same ids
       with other content, and the last clip shares stream 0 with the first, so its NEW_SEQUENCE job comes in
       the middle of the run. Each clip's pictures, completions and error records must equal the model's decode of
       that clip alone, and the clean clips' pictures ffmpeg's
   * - class_syntax_range, class_cabac_offset, class_end_of_slice, class_rbsp_leftover, class_ref_missing,
       class_param_set, class_slice_order, class_unsupported, damage_model, class_ctu_bits
     - one clip for each error class that a byte edit raises (``TOP_CLASSES`` in ``dv/top/top.mk``:
       a flipped SPS bit, 0xFFFF at the start of slice data, a flipped slice-data bit, a flipped
       slice-header bit in a WPP picture, a dropped P slice, a dropped SPS, a repeated second slice, an SPS
       bit that makes chroma_format_idc 0; TRUNCATED comes from ``damage_model``). CTU_BITS comes from the
       writer's ``ctu_bits`` profile (``TOP_WRITTEN``), whose 16x16 CTUs take about 11,500 bits each against
       5,120. Every record is matched field by field with the model's (stream, POC, slice address, CTU
       address, NAL offset, bit offset, class), and the pictures and completions too. WATCHDOG and BUS have
       the ctu_watchdog, job_limit, bus_data and desc_loop tests below
   * - first_slice_flag_cleared, first_slice_flag_set
     - first_slice_segment_in_pic_flag of ``b8_slices`` cleared in the first segment of its second picture
       (both segments refused as SLICE_ORDER at bit 16, the picture concealed whole, and REF_MISSING in the
       pictures that reference it) and set in the second segment of that picture (a second first segment in the
       job), compared with the model
   * - sps_change, sps_change_vui, pps_change_in_picture
     - parameter sets changed where the standard forbids it, from the writer's ``sps_change``,
       ``sps_change_vui`` and ``pps_change`` profiles (``TOP_WRITTEN``), with the writer's access units as
       jobs: SPS 0 sent with other contents before a P picture (PARAM_SET in that picture and the next, both
       concealed whole, the next IDR picture decoded with the new contents), the same with another VUI only,
       and PPS 0 sent with other chroma QP and deblocking offsets between the
       two slices of a picture (PARAM_SET at the second slice, which is concealed). Pictures, completions and
       records are compared with the model alone
   * - sps_resent, pps_resent, pps_replace
     - the allowed cases beside them: the active SPS sent again unchanged before every P picture, PPS 0 sent
       again unchanged between the slices of every picture and changed between pictures, and PPS 0 changed
       before every picture (``writer_pps_replace_luma_sao``). No record may be raised. sps_resent and
       pps_replace are compared with ffmpeg, pps_resent with the model, because ffmpeg refuses any PPS between
       two slices of a picture
   * - err_fifo_damage
     - 16 damaged clips, one a stream, with no error record popped until the end: 72 errors in the model, so the
       FIFO holds 64 records that equal the model's first 64 field by field, ERR_DROPPED is 8, ERROR_DROPPED
       is set, each completion counts its job's errors as the model does, and every picture, damaged or not,
       equals the model's. The first 70 records come from the header parser, whose records follow job order
   * - hdr_tid_irap, hdr_tid_sps, hdr_tid_tsa, hdr_level_undefined, hdr_nesting_flag, hdr_level_width,
       hdr_level_dpb, hdr_reorder_dpb, hdr_ctb_size, hdr_conf_window, hdr_pps_trailing
     - one byte edit (``TOP_CONSTRAINTS``) for each constraint of the NAL unit header and parameter sets in the
       Errors section of the interface specification: TemporalId 2 in an IDR slice and 1 in an SPS, a TRAIL_R
       picture turned into a TSA picture with TemporalId 0, general_level_idc 31, sps_temporal_id_nesting_flag
       0 with one sub-layer, level 1 for a 768-sample width, level 1 with sps_max_dec_pic_buffering_minus1 8
       at 200x120, sps_max_num_reorder_pics 4 above it, CtbLog2SizeY 7, a conformance window wider than the
       picture, and a 1 bit after a PPS's stop bit
   * - hdr_later_nal_type, hdr_later_tid, hdr_later_poc, hdr_later_rps, hdr_later_tmvp, hdr_later_collocated,
       hdr_later_no_output, hdr_later_output_flag, hdr_header_alignment, hdr_ref_tid, hdr_leading_poc,
       hdr_trailing_poc, hdr_poc_repeat
     - the same for the slice segment header: a later segment of ``b8_slices`` (``writer_output_flags`` for
       pic_output_flag) whose nal_unit_type, TemporalId, POC LSB, RPS, slice_temporal_mvp_enabled_flag,
       collocated picture or no_output_of_prior_pics_flag differs from its first segment's, a zero
       alignment_bit_equal_to_one, a P picture of ``p8_200x120`` raised to TemporalId 1 while the next one
       references it, a P picture turned into a RADL picture, a RASL picture of ``b8_open_gop`` turned into a
       trailing picture, and a POC LSB changed to that of the previous picture
   * - written_level_size, written_pcm_min, written_rps_size, written_lt_sum
     - writer profiles (``TOP_WRITTEN``) that break a limit no single byte edit reaches: 256x160 at level 1,
       8x8 PCM blocks with 16x16 coding blocks, an SPS RPS of three pictures with
       sps_max_dec_pic_buffering_minus1 2 (each SPS after a legal first sequence, so the stream has pictures),
       and long-term entries beyond sps_max_dec_pic_buffering_minus1
   * - written_cu_qp_delta_range, written_mvd, written_level_prefix, written_level_range, written_last_ctu,
       written_entry_point, written_end_of_subset
     - writer profiles that break one slice-data limit once: CuQpDeltaVal 26, an MVD of 2^15, a level whose
       coeff_abs_level_remaining prefix has 18 ones, a level of 32,768, end_of_slice_segment_flag 0 at the
       picture's last CTU, the first entry point one byte late, and end_of_subset_one_bit 0
   * - conceal_first_header, conceal_dependent_after_pps, conceal_dependent_after_poc, conceal_deblocking
     - the concealment rules (``TOP_CONCEAL``): slice_type 6 in the first picture of ``intra8_64x64``, after its
       PPS and SPS were activated (the picture concealed whole in grey with POC 1); an independent segment of
       ``writer_slices_dependent`` refused for another PPS id in its IDR picture and for another POC in its
       third picture, each followed by dependent segments that are concealed; and ``p8_200x120_truncate2`` for
       the filtering next to concealed CTUs. All compared with the model
   * - ctu_watchdog
     - CTU_LIMIT of 1,000 cycles on ``intra8_64x64``: one WATCHDOG record per picture from the CTU watchdog
       (source 11) with the stream, POC, slice 0 and CTU 0, IRQ bit 4, completion within 20,000 cycles of the
       interrupt bit being seen, status decoded, damaged, one concealed CTU and a mid-grey picture
   * - bus_data
     - SLVERR on the bitstream buffer past its first 256 bytes: a BUS record with the job's stream and tag, a
       decoded and damaged picture, and error counts equal to the records
   * - mf_read_error
     - SLVERR on every read of the first picture's motion field in ``p8_crop_100x60``: BUS records from nv_axi
       only (none from nv_mvd) for the second picture, which completes damaged with its error count equal to
       its records, the first picture clean and the third, which predicts from the second, damaged
   * - desc_loop
     - two descriptors pointing at each other without LAST: one BUS record with detail 3 and completion with no
       picture
   * - lost_header, duplicate_first_slice, trail_n_reference
     - the only slice header of the second picture of ``p10_72x40`` names a PPS never received (the picture is
       concealed whole with the previous POC plus one); the first slice of the second picture of
       ``b8_slices`` repeated inside its job; the first P picture of ``p10_72x40`` turned from TRAIL_R into
       TRAIL_N while later pictures reference it. All compared with the model
   * - slice_overrun
     - a flipped bit in the first slice of ``b8_slices`` makes it run into the second slice's first CTU without
       end_of_slice_segment_flag (END_OF_SLICE), compared with the model
   * - conceal_resume
     - a flipped bit in the one-CTU middle slice of the first picture of ``writer_inter_b`` ends its NAL unit
       inside slice data (TRUNCATED at CTU 3): that CTU is concealed and the next slice is decoded, compared with
       the model (damage stream d0061 of seed 1 concealed the rest of the picture before the concealment query
       named the segment's address)
   * - conceal_weighted
     - ``writer_weighted`` cut in its second access unit, a P picture with explicit weights: the two CTUs after
       the cut are concealed as plain copies, compared with the model (the design weighted them with the aborted
       slice's weights, and a picture concealed whole at the start of a stream with whatever the slice record
       held, as in damage stream d0024 of seed 1)
   * - ref_missing_grey
     - the first two access units of ``writer_sub_layers`` without the IDR slice: the P picture's two list 0
       entries both name the missing POC 0 with no concealment reference, so both are one mid-grey picture in the
       motion vector prediction and the deblocking's motion test, compared with the model (damage stream d0010 of
       seed 1: the grey entries took an unwritten slot, and nine luma samples at the CTB corner (48, 32) differed)
   * - ref_missing_persist
     - all six access units of ``writer_sub_layers`` without the IDR slice (``TOP_PERSIST``): the picture generated
       for the missing POC 0 stays in the DPB, so only the first P picture records REF_MISSING and the later
       pictures that name POC 0 refer to the generated picture, compared with the model
   * - sps_enlarged
     - the first SPS of ``intra8_64x64`` edited to 64x96 against 64x64 buffers: an UNSUPPORTED record for that
       job, no picture and no write outside the buffers, and the later units decode clean
   * - sps_pitch, hdr_layer_id, hdr_vps_missing, slice_gap, hdr_later_rasl, written_pps_range
     - the rules of the second detection round (``TOP_DETECT`` and the writer profile pps_range), each compared
       with the model record by record: bit_depth_luma_minus8 and bit_depth_chroma_minus8 of ``intra8_ctu16``
       made 1, so its P010 rows exceed the 8-bit job's pitch; nuh_layer_id 1 in the IDR slice of
       ``intra8_64x64``; sps_video_parameter_set_id 8 in ``b10_hier_72x40``; the dependent segment at CTU 41 of
       ``writer_slices_dependent`` removed, so the independent segment at 42 starts after a gap; a later
       segment of the IDR picture of ``b8_slices`` turned into RASL_R; and a PPS whose range extension scales
       the luma SAO offsets
   * - hdr_truncated_ptl, hdr_truncated_pps_extension, dependent_slice_record, hdr_sps_range_tool,
       hdr_truncated_pps_flags
     - record fields that the damage campaign found apart from the model's (``TOP_FIELDS``): an SPS that ends
       inside general_reserved_zero_43bits and a PPS that ends after pps_range_extension_flag (TRUNCATED at
       the element the unit ends in), END_OF_SLICE in a dependent segment of
       ``writer_slices_dependent_across``, whose record names the slice's independent segment, and an SPS of
       ``intra8_nosao_nodbk`` with sps_extension_present_flag set, whose first range extension flag is 1
       (UNSUPPORTED at that flag, before the unit ends), and a PPS of ``writer_inter_ltr`` cut where
       entropy_coding_sync_enabled_flag begins (TRUNCATED at that flag)
   * - same_tag
     - ``b8_wpp_ctu16`` with tag 0 on every job (``+same_tag``): a reference is taken as in flight by its queue
       slot, so the clip decodes equal to ffmpeg
   * - pic_number_reuse
     - ``b10_hier_72x40`` on stream 0 and ``p10_72x40`` on stream 1, both 72x40, with nv_hdr built with 10
       picture numbers (``tb_nv_vdec_reuse``). Jobs go in the order 0 0 0 1 0 1 0 1 ... (``+order``), so from
       the thirteenth picture on the free queue is empty at each picture start: stream 1's POC 4 drops its
       POC 0 and stream 0's next picture takes that number, and twice more the other way round. Both streams
       must equal ffmpeg, and a checker on the mv stream fails the test unless a number released by one
       stream's picture is taken by the other stream's next picture start
   * - hdr_cut_vps, hdr_cut_sps, hdr_cut_pps
     - parameter sets cut short inside an element that follows other fixed-length elements, after a legal
       sequence (writer profiles cut_vps, cut_sps and cut_pps): each gives TRUNCATED at the first bit of that
       element, among them general_profile_compatibility_flag[8], dpb_output_delay_length_minus1 in a VPS,
       pcm_sample_bit_depth_chroma_minus1, transfer_characteristics and two HRD length fields in an SPS, and
       eight PPS elements
   * - hdr_pair_range
     - SPSs whose limit joins two elements, each SYNTAX_RANGE at the second (writer profile pair_range):
       PcmBitDepthC above BitDepthC, Log2MaxIpcmCbSizeY, CtbLog2SizeY, MinTbLog2SizeY against MinCbLog2SizeY and
       MaxTbLog2SizeY, and the width against MinCbSizeY, which is SYNTAX_RANGE at the bit after the SPS's last
       element
   * - hdr_msb_cycle_range
     - delta_poc_msb_cycle_lt at its bound of 2^24 gives no record, and 2^24 + 1 gives SYNTAX_RANGE at the
       element: that slice is refused and its picture is concealed whole as POC 3, while its record carries POC 4,
       the POC that its header gives
   * - ref_missing_poc
     - an IDR picture, then POC 2 naming the POC 1 that was never sent: REF_MISSING at bit 29 carries POC 2
   * - slice_gap_pcm
     - the middle of three independent one-CTB PCM segments lost: SLICE_ORDER at the third segment's
       slice_segment_address, CTU 1 concealed from POC 0
   * - ref_missing_persist_start
     - a stream that starts at POC 2, whose RPS names POC 1: the grey picture made for POC 1 stays in the DPB,
       so POC 3, which names POC 2 and POC 1 and predicts from POC 1, gives no record and is damaged
   * - dpb_full_conceal
     - POC 0 to 15 fill the 16 DPB slots and POC 16 loses its first segment: POC 16 is concealed whole and not
       stored (COMP_W2[7] set, slot and release mask 0), and POC 18 finds POC 0, is not damaged and equals
       the model, whose decode of it equals ffmpeg's decode of the whole stream
   * - poc_wrap, poc_prev_tid0
     - PicOrderCntVal across many wraps of slice_pic_order_cnt_lsb with MaxPicOrderCntLsb 16, from the writer
       profiles of the same names: 40 P pictures of 64x48 in one sequence, and 26 pictures in groups of six
       POCs. Each group begins with a TRAIL_R or CRA picture, followed in decoding order by two pictures of
       lower POC that must not become prevTid0Pic: pictures of TemporalId 1, TRAIL_N pictures, RASL pictures
       (decoded, since their CRA picture is not the first picture) or RADL pictures. The last of each group
       lies 11 below the next group's first picture, whose POC comes out 16 too low if that picture is taken.
       Every completion's POC must equal the model's in decoding order, the pictures ffmpeg's in the output
       order that the records give, and no record may be raised. A copy of the model that leaves out any one
       of the four exclusions gives a wrong POC at the first picture after the groups of that kind. Both
       streams are also in the nv_hdr suite, whose expected POCs come from ffmpeg's header trace
   * - cra_curr, cra_curr_sps, cra_curr_lt, bla_curr
     - NumPicTotalCurr of a BLA or CRA picture inside the stream, from the writer profiles of the same names:
       16x16 PCM pictures with MaxPicOrderCntLsb 16, one job each, an IDR picture, TRAIL_R POC 4, an I picture at
       POC 8 whose RPS marks POC 4 as used, and TRAIL_R POC 12, which copies POC 8. POC 8 is a CRA picture with
       the set in its slice header, taken from the SPS or given as a long-term entry, or a BLA_W_LP picture.
       Job 3 must give SYNTAX_RANGE from nv_hdr at short_term_ref_pic_set_sps_flag (bit 26), and in bla_curr
       REF_MISSING at the same bit after it (``+record_source=2``). Every job must complete decoded and not
       damaged, and every picture must equal ffmpeg's (``+compare_all``). The records and completions are the
       model's. The same streams are tests of the full suite

   * - count_write_errors
     - every write burst into one buffer of a job answered with SLVERR or DECERR, for each buffer in turn (the
       reference copy's luma and CbCr planes, the luma and chroma planes, the motion field) and for
       ``writer_pcm_idr`` (32x16) and ``writer_pcm_segments`` (48x32), twelve jobs queued back to back: one BUS
       record of nv_axi per failing burst with the job's stream and tag, COMP_W6 equal to the records of the job,
       and the jobs without a fault decoded clean and equal to ffmpeg
   * - count_limit_sweep
     - ``writer_pcm_segments`` with a fixed memory latency of 30 cycles and no backpressure, its active cycles
       taken from COMP_W7 without a limit, then JOB_LIMIT stepped a cycle at a time from 40 cycles before the
       shortest run to 2 after the longest, one job at a time. Each job's records are the job limit's WATCHDOG
       record alone or none, COMP_W6 equals them, a job whose limit lies 32 cycles or more before its COMP_W7
       has the record and one whose limit is at or after it has none, an aborted job's CTUs are each ffmpeg's
       or mid-grey (as many as COMP_W6 counts concealed), and a decoded one is ffmpeg's picture. With
       ``+queued=3`` the sweep is then repeated with three jobs committed at once for every third limit; that
       run (seed 141) takes about 406,000 cycles and 12 GB of memory in the simulator, so it is not in the
       suite, and queued_kill checks the same case
   * - queued_kill, queued_kill_fine
     - three jobs of ``writer_pcm_segments``, each group on its own stream, committed at once at a fixed memory
       latency of 30 cycles: the second job ends in its front end, and JOB_LIMIT is then set for the third, which
       waits behind it, so that its kill falls across its own decode (queued_kill from 2,900 to 5,350 cycles in
       steps of 350, queued_kill_fine from 4,560 to 4,616 in steps of 8). Every job gets the checks of
       count_limit_sweep, and the test fails unless a third job is killed with part of its picture decoded
   * - limit_kill_pcm, limit_kill_intra, limit_kill_next_job
     - JOB_LIMIT swept across a whole job (fixed fractions of its length without a limit, and fine steps over
       its first part, where the bitstream is fetched), memory latency 10 to 40 cycles: ``writer_pcm_segments``
       and ``writer_pcm_idr``, and ``intra8_200x120``. A killed job has the job limit's WATCHDOG record and no
       other, COMP_W6 equals its records, its status is aborted or decoded, a picture with a concealed CTU is
       damaged, every byte of a written picture is written once, the CTUs of a PCM picture are each ffmpeg's or
       mid-grey (as many as are counted concealed), and an unconcealed non-PCM picture is ffmpeg's.
       limit_kill_next_job puts JOB_LIMIT 334 ahead of the steps and leaves out the fine ones, so each job's
       picture must survive the kills of the jobs before it
   * - bus_damage_ref_read, bus_damage_mf_read, bus_damage_sample_write, bus_damage_ref_write
     - ``recovery/inter8_tmvp_32x16`` (I, P, P, each P picture listing only the picture before it), run twice,
       with one burst answered SLVERR in picture 1 and then in picture 2: the first reference-sample read
       (IDs 8 to 15), the collocated motion-field read (ID 2), a write of the picture's luma samples or a write of
       its reference copy's CbCr plane. The picture of the failing burst and the pictures that reference it are
       damaged, the others are not and equal ffmpeg's, every picture is decoded without concealment and written
       once, and the failing burst gives exactly one BUS record, from nv_inter for the reference read and from nv_axi
       for the others
   * - reset_async
     - a register read and a register write whose responses the host holds (RREADY and BREADY low), IRQ_STATUS
       bit 3 set and enabled and memory reads outstanding, then i_rst_n falling 1, 4 and 8 time units after a
       rising edge (three rounds): every valid and ready output of both buses and o_irq sampled low right after
       the fall and between the next edges, and the registers at their reset values afterwards

Every decoded completion is checked against the model's not-stored flag, and no completion may name a DPB slot
that a reference picture of its stream still holds, as the release masks of the earlier completions tell.

BLA and CRA pictures with a current reference
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A BLA or CRA picture whose RPS marks a short-term or long-term entry as used by the current picture breaks
7.4.7.2 (NumPicTotalCurr not 0). The reference model records SYNTAX_RANGE at short_term_ref_pic_set_sps_flag of
the picture's first segment, ahead of any REF_MISSING record of the picture, and decodes the picture.

The nv_hdr suite drives the unit alone with streams from ``dv/hdr/gen_streams.py``. Each has 16x16 pictures with
MaxPicOrderCntLsb 16: an IDR picture of POC 0, a TRAIL_R P picture of POC 4 with the slice-header RPS {-4, used},
the I picture of POC 8 given below and a TRAIL_R P picture of POC 12 with {-4, used} (cra_first_used has only the
last two). In cra_used_two_slices the pictures are 32x16, two CTBs, and POC 8 is two slices, the second at CTB 1
with the same RPS. The expected records (class, bit 26, slice 0, CTU 0 and the NAL unit offset, in order) come
from the generator. Each SYNTAX_RANGE record must also carry detail 80, the value that the Errors section of the
nv_hdr document gives, and each REF_MISSING record detail 4, the low byte of the POC that the generator's entry
names. The picture and slice fields and the reference lists come from ffmpeg's header trace, and with them every
test also checks that POC 8 is decoded and that the list of POC 12 holds POC 8. Every test runs with
``+poc_check``. The reference model, run once on each of the twelve streams, gives the same class, bit, slice,
CTU and NAL unit offset as the generator for every record of these pictures, and records nothing else in their
headers (its END_OF_SLICE and TRUNCATED records come from the filler that stands for slice data, which nv_hdr
does not parse). The model gives no detail.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Test
     - Picture of POC 8
     - Records
   * - cra_used_slice_rps
     - CRA, slice-header RPS {-4, used}
     - SYNTAX_RANGE
   * - cra_used_sps_rps
     - CRA, the SPS's only set {-4, used} (short_term_ref_pic_set_sps_flag 1)
     - SYNTAX_RANGE
   * - cra_used_long_term
     - CRA, short-term {-8, not used} and a slice-header long-term entry for POC 4, used
     - SYNTAX_RANGE
   * - cra_used_long_term_sps
     - CRA, short-term {-8, not used} and the second SPS candidate (POC LSB 4, used) through lt_idx_sps
     - SYNTAX_RANGE
   * - cra_used_two_entries
     - CRA, slice-header RPS {-4, used} and {-8, used}, so NumPicTotalCurr 2
     - SYNTAX_RANGE
   * - cra_used_two_slices
     - CRA of two slices, each with the slice-header RPS {-4, used}
     - SYNTAX_RANGE, from the first slice only
   * - bla_used
     - BLA_W_LP, slice-header RPS {-4, used}, whose entry finds no picture
     - SYNTAX_RANGE, then REF_MISSING
   * - bla_w_radl_used
     - BLA_W_RADL, otherwise as bla_used
     - SYNTAX_RANGE, then REF_MISSING
   * - bla_n_lp_used
     - BLA_N_LP, otherwise as bla_used
     - SYNTAX_RANGE, then REF_MISSING
   * - cra_first_used
     - CRA that starts the stream (NoRaslOutputFlag 1), slice-header RPS {-4, used}
     - SYNTAX_RANGE, then REF_MISSING
   * - cra_none_used
     - CRA, short-term {-8, not used} and a slice-header long-term entry for POC 4, not used
     - none
   * - idr_mid_stream
     - IDR_W_RADL, so POC 0 again, and the P picture after it is POC 4
     - none

cra_none_used and idr_mid_stream guard against a check that fires too often. cra_used_two_entries,
cra_used_two_slices, bla_w_radl_used, bla_n_lp_used and the detail check each fail on a slip of the check that
the other tests pass (h07 to h13, under nv_hdr in Unit suites against planted faults). At the top level the
tests cra_curr, cra_curr_sps, cra_curr_lt and bla_curr decode writer streams of the same kind through the whole
decoder, as the table of top-level tests gives.

Damage campaign
---------------

``dv/damage/generate.py`` makes damaged streams from the clean clips and writer streams of ``dv/tests/cases``,
reproducibly from a seed and a count. A clip is used when the known-issues list does not name it,
dv/writer/with_records does not list it as breaking a rule on purpose, ffprobe gives an 8- or 10-bit 4:2:0
format, its pictures hold at most 128 x 96 luma samples (``b8_slices`` is kept for its several slices a picture),
and the model and ffmpeg agree byte for byte on its first two access units, which form the base stream. Every damaged stream is a base stream with one edit, and its ``.jobs`` file keeps the base's
access-unit boundaries, so a damaged NAL unit header never moves a job boundary. The stream files go to
``build/damage/streams`` with ``manifest.jsonl``, which names the kind, the source, the donor, the edit and the
damaged slices, each with its job, NAL unit and the CTU where the damage starts (from the model's CTU map of the
base stream). Half of the slice-data flips, slice-header flips and cut units keep only the first access unit, to
keep the run short.

==================== ===== ================================================================================
kind                 share edit
==================== ===== ================================================================================
flip_data            320   one bit of a CTU's slice data, the CTU drawn first
flip_slice_header    100   one bit of a slice segment's NAL unit header or slice header
flip_param_set       80    one bit of a VPS, SPS or PPS (SPS and PPS twice as likely)
truncate_unit        80    a VCL NAL unit cut at a random byte, the rest of its access unit dropped
truncate_stream      40    the same, with every later access unit dropped
drop_nal             100   an SPS, PPS or VCL NAL unit removed
duplicate_nal        80    a VCL NAL unit repeated right after itself
swap_param_set       60    an SPS or PPS replaced by another clip's one of the same type
splice_param_set     50    another clip's VPS, SPS and PPS put in front of the second access unit
splice_idr           60    another clip's first access unit (parameter sets and IDR picture) spliced in
job_limit            30    no edit, JOB_LIMIT drawn from 4,000 to 20,000 cycles
==================== ===== ================================================================================

The damaged slice of an edit is the slice it changes (flips and cuts in slice NAL units, the repeated copy), or
the first slice decoded after it (parameter-set edits, dropped NAL units, splices). Its first damaged CTU is the
CTU whose slice data holds the changed byte or the cut, or the slice's first CTU. A slice is flagged when an error
record of its job points into its NAL unit, or, for the second group, into a NAL unit of that job up to the
slice.

``dv/damage/campaign.py`` decodes each stream with the model (``--jobs``), then runs the streams through
``+test=campaign`` in batches of ten, one simulation per batch, with a reset before each stream, JOB_LIMIT at
400,000 cycles unless the kind sets it, and the memory model at its defaults (50 to 400 cycles of latency, 20 %
backpressure). It scores the logs against the manifest, the model's dumps and ffmpeg's pictures of the base
stream, and prints each figure with its target, and then every miss with stream, seed, kind and edit, picture,
slice (NAL offset) and reason.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Figure
     - Target
     - Measured as
   * - damaged slices flagged
     - at least 95 %
     - a record of the damaged slice with stream, POC, slice, CTU, bit offset and class
   * - flagged slices with the first record within 2 CTUs
     - at least 90 %
     - first record's CTU address at most 2 from the first damaged CTU
   * - watchdog expiries handled within 20,000 cycles
     - every one
     - job limit: COMP_W7 less JOB_LIMIT; CTU watchdog: completion read less record read
   * - pictures with every CTU written exactly once
     - every one
     - the memory model's write count per byte of the coded picture, at the picture's size in the model
   * - jobs completed within their bound
     - every one
     - a completion for each job, COMP_W7 at most JOB_LIMIT plus 20,000
   * - pictures concealed and marked as the model does
     - every one
     - POC, damaged flag and concealed CTUs equal to the model's, in decode order, which is how resuming at the
       next slice is seen
   * - clean pictures equal to ffmpeg's
     - every one
     - every picture that the campaign's own record calls clean (below), whatever either decoder marks, against
       ffmpeg's picture of the clean base stream; a clean picture that is refused or not output is a miss
   * - clean pictures not marked damaged
     - every one
     - the damaged flag of the completion of every clean picture
   * - streams with no write outside the job's buffers, streams run to their end
     - every one
     - the memory model's write windows, and the stream's end line in the log

Which pictures are clean comes from the campaign's construction, never from either decoder's marking. Each job
of a damaged stream is paired with the access unit of the clean base stream it was made from (the donor's first
access unit for a spliced one). A job is clean when its bytes equal that access unit, when the parameter sets
received since the last first access unit of a clip are those of the clean stream, and when every picture of
its reference picture lists is a clean job decoded since the last IDR or BLA picture. The lists are those of
the model's slice dump of the clean base stream, so an RPS entry that no list uses makes no picture damaged. A
spliced picture larger than the job's buffers, which the testbench sizes for the stream's own clip, must be
refused and is not clean. A smaller spliced picture is compared in the top-left corner of the testbench's
frame, and one of another bit depth is counted as not compared. The job-limit streams have no edit and are not
scored for recovery. By this rule an unchanged IRAP picture after the damage is clean when the parameter sets
in force are intact, and so is every later picture that references only clean ones. An IRAP picture that takes
a damaged parameter set is not clean.

Five more figures are printed without a target: damaged slices flagged by the model (what the specification's
checks can find), first records equal to the model's in every field, completions whose error count equals
their records, clean pictures that the model does not mark damaged, and output pictures equal to the model's,
damaged ones included. A difference in the last figure is listed with the other misses, marked as having no
target. ``make damage-campaign`` runs all 1,000 streams of seed 1, three simulations at a time, and writes
``build/damage/campaign.txt``. ``make damage-ci`` runs the first five streams of each kind of the same draw (55
streams), two simulations at a time (``DAMAGE_CI_SIMS``). It passes when every target is met, or when each
missed target is waived by its ``damage/ci`` line in ``dv/known_issues``. The line names each waived figure as
``{figure: value %}``, with the name that the campaign prints and the value measured when it was listed, for
example ``{damaged slices flagged: 86.0 %}``. The run fails on a missed target that the line does not name, on a
group that does not parse or names no target, on a waived figure below its listed value and on a waived figure
that is met, which must then be taken off the line. A waived figure above its listed value passes with a note. A
target figure that the run did not measure counts as missed, except the watchdog figure in a run without an
expiry. A stream whose simulation stopped before its end fails the run whatever the line says, because its
figures could not be scored (a simulation stopped by the machine running out of memory was seen once with four
at a time beside other work).

``make damage-campaign`` ran on commit 10f1cd9 four simulations at a time, in 4,943 s, beside other work. One
simulation (streams d0560 to d0569) was stopped by the machine running out of memory after nine of its ten
streams, so the run counts as failed and d0569 was not scored. The figures over the 999 streams that ran are in
the first table. The damaged marking, the pitch and the detection figures are explained below the tables.

=================================================== ======================= ===============
figure (make damage-campaign, 10f1cd9)              measured                target
=================================================== ======================= ===============
damaged slices flagged                              88.6 % (859 of 969)     at least 95 %
flagged slices with the first record within 2 CTUs  90.1 % (774 of 859)     at least 90 %
watchdog expiries handled within 20,000 cycles      22 of 22                every one
pictures with every CTU written exactly once        1,491 of 1,511          every one
jobs completed within their bound                   1,794 of 1,794          every one
pictures concealed and marked as the model does     1,457 of 1,469          every one
clean pictures equal to ffmpeg's                    435 of 435              every one
clean pictures not marked damaged                   425 of 435              every one
streams with no write outside the job's buffers     999 of 999              every one
streams run to their end                            999 of 1,000            every one
=================================================== ======================= ===============

Per damage kind, damaged slices flagged by the design, by the model of that commit and by the model with the
rules of the second detection round (scored again from the same logs with ``campaign.py --score-only``), and
first records within 2 CTUs:

=================== ============ ============ ============ ============
kind                flagged      model        model, new   within 2
                                              rules
=================== ============ ============ ============ ============
drop_nal            85 of 100    85 of 100    87 of 100    80 of 83
duplicate_nal       80 of 80     80 of 80     80 of 80     80 of 80
flip_data           312 of 320   312 of 320   312 of 320   260 of 312
flip_param_set      56 of 80     53 of 80     56 of 80     54 of 56
flip_slice_header   73 of 99     73 of 99     88 of 99     61 of 73
splice_idr          36 of 60     36 of 60     36 of 60     31 of 36
splice_param_set    44 of 50     44 of 50     45 of 50     44 of 44
swap_param_set      53 of 60     53 of 60     54 of 60     44 of 53
truncate_stream     40 of 40     40 of 40     40 of 40     40 of 40
truncate_unit       80 of 80     80 of 80     80 of 80     80 of 80
all                 859 of 969   856 of 969   878 of 969   774 of 859
=================== ============ ============ ============ ============

All 20 pictures not written exactly once come from SPSs whose P010 rows exceed an 8-bit job's pitch (d0328,
d0600, d0632 and d0690 with 10-bit SPSs swapped in, d0979 and d0988 at an IDR picture), which the interface
specification now refuses and nv_hdr does not yet (``sps_pitch``). The 12 marking differences, 10 of them clean
pictures marked damaged, are pictures of I slices after a damaged picture that nv_hdr marks through an RPS entry
that no reference list uses (``written_level_range``). The earlier run's untraced write-once misses, d0431 and
d0547, were written exactly once in this run. Of the 19 first records unequal to the model's, the model was
wrong in six and was changed: the position and class of a 1 bit after end_of_slice_segment_flag (d0075, d0191,
d0943), the POC-order checks made only after the whole header (d0535, d0709), and the position of a unit that
ends inside an Exp-Golomb code (d0966). The other 13 are the design's and have directed tests: TRUNCATED
positions inside parameter sets (``hdr_truncated_ptl``, ``hdr_truncated_pps_extension`` and
``hdr_truncated_pps_flags``, for d0021, d0118, d0167, d0415, d0444, d0448, d0476 and d0946), an SPS range
extension tool flag (``hdr_sps_range_tool``, d0314) and the slice named in a record from a dependent segment
(``dependent_slice_record``, d0036, d0505, d0737, d0743).

The 20 streams behind those misses (the six with pictures not written once, the twelve with marking
differences, d0569, which did not run, and d0010) were run again in two simulations on the merged design of
commit 52a901d, with this branch's model, and scored with ``campaign.py --score-only``. Every picture was written
exactly once and concealed and marked as the model does, and no clean picture was marked damaged. The one miss
left is d0010's slice, whose nuh_layer_id flip nv_hdr drops without the record that ``hdr_layer_id`` asks for.
This is no campaign figure, since the other 980 streams were not run on that design.

``make damage-campaign`` then ran whole on the merged design of commit 52a901d (three simulations at a time,
2,708 s, all 1,000 streams), with the model of this branch's rules up to the Exp-Golomb position fix. Every
target but the first was met.

=================================================== ======================= ===============
figure (make damage-campaign, 52a901d)              measured                target
=================================================== ======================= ===============
damaged slices flagged                              89.0 % (863 of 970)     at least 95 %
flagged slices with the first record within 2 CTUs  90.3 % (779 of 863)     at least 90 %
watchdog expiries handled within 20,000 cycles      22 of 22                every one
pictures with every CTU written exactly once        1,504 of 1,504          every one
jobs completed within their bound                   1,796 of 1,796          every one
pictures concealed and marked as the model does     1,463 of 1,463          every one
clean pictures equal to ffmpeg's                    436 of 436              every one
clean pictures not marked damaged                   436 of 436              every one
streams with no write outside the job's buffers     1,000 of 1,000          every one
streams run to their end                            1,000 of 1,000          every one
=================================================== ======================= ===============

The model flags 879 of the 970 slices (90.6 %). The design's 16 fewer are the checks of the second round that
nv_hdr does not make yet (``hdr_layer_id``, ``hdr_vps_missing``, ``slice_gap``), mostly in flip_slice_header
(74 of 100 against the model's 89). Of the 13 first records unequal to the model's, 12 are nv_hdr's TRUNCATED
positions, its SPS range extension flags and the gap rule, each with its directed test, and one (d0966) was the
model's, fixed after that merge.

``make damage-ci`` on the design of commit 81edda4 (55 streams, two simulations at a time, 101 s and 171 s in
two runs with the same figures, on a machine shared with other work):

=================================================== ======================= ===============
figure (make damage-ci, 55 streams)                 measured                target
=================================================== ======================= ===============
damaged slices flagged                              86.0 % (43 of 50)       at least 95 %
flagged slices with the first record within 2 CTUs  95.3 % (41 of 43)       at least 90 %
watchdog expiries handled within 20,000 cycles      6 of 6                  every one
pictures with every CTU written exactly once        88 of 88                every one
jobs completed within their bound                   108 of 108              every one
pictures concealed and marked as the model does     82 of 82                every one
clean pictures equal to ffmpeg's                    30 of 30                every one
clean pictures not marked damaged                   30 of 30                every one
streams with no write outside the job's buffers     55 of 55                every one
streams run to their end                            55 of 55                every one
=================================================== ======================= ===============

The model also flags 43 of the 50 damaged slices, and the seven left are damage that no check finds (below). The
first misses of the waiver were shown on copies of this run's results, scored again with ``campaign.py
--score-only``. A picture reported as written twice, a write outside the job's buffers, one completion past its
bound and one changed luma sample of a clean picture each failed the run, on its own missed figure, with damaged
slices flagged still waived.

On commit 6d41d9b, whose RTL is that of 032706a, the subset is drawn from a clip set with the two POC streams
added, so its streams differ: 90.0 % (45 of 50) of damaged slices flagged, as the model flags, 93.3 % (42 of 45)
within 2 CTUs, and every other target met (``make damage-ci`` in ``make ci``, 72 s). On commit ad14051, whose
nv_hdr checks NumPicTotalCurr of BLA and CRA pictures, the draw is the same, since the writer streams that break
a rule on purpose are no sources, and so are the figures (64 s).

On commit ea79468 the subset flagged 82.0 % (41 of 50). Two pictures were not written exactly once and seven
were not marked as the model marks them.
The two pictures not written exactly once and six of the seven marking differences come from the model and are
settled by the interface specification on its side: the job's buffers (d0029), a first slice header that fails
after activation (d0024, d0055) and a RASL picture after a spliced IDR picture (d0080). The seventh belongs to
nv_hdr's dependent segments after a repeated first segment (d0019). d0024, d0029, d0055 and d0061 were run once
more on commit a152134 with the model of the model's own branch: d0029, d0055 and d0061 then matched in pictures,
marking and writes, and d0024 matched in marking but not in samples, which the nv_inter change of ea79468 fixed.

Damage that no check finds
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slices that the reference model does not flag bound what any check of the specification can reach. Over the
970 damaged slices of seed 1, the rules of the interface specification before the second detection round
(nuh_layer_id against vps_max_layer_id, the VPS of an activated SPS, a gap after a cleanly ended segment, the
job's pitch) let the model flag 857 (88.4 %), and with them 879 (90.6 %). The 91 slices it still leaves
unflagged fall into three groups, counted per kind below. The campaign's figure counts every one of them as a
miss.

* The damaged stream is still legal, or the flip gives another legal value. Here belong a spliced IDR picture
  followed by the clip's own next IDR picture, or by a picture whose references resolve to it at the same size,
  and a re-sent SPS or PPS dropped while the earlier copy stands, or the IDR picture of a job of parameter sets
  only. So do flips of constrained_intra_pred_flag, amp_enabled_flag, VUI fields, a scaling list coefficient,
  flags that only P or B slices read in a picture of I slices, and the profile compatibility and reserved bits
  that the standard tells decoders to ignore. A NAL unit type can stay legal (IDR_W_RADL and IDR_N_LP, or an
  unspecified type that is ignored), and so can PCM sample bits and slice data whose flip leaves another legal
  arithmetic-coded path.
* The damage is flagged, but not in the scored slice: the first picture has I slices only and a later job's P or
  B slices fail, or the record comes in another job than the damaged slice's.
* The stream breaks a rule that no check implements: the last slice segment of a picture dropped, so the
  picture ends short in a job that is not the scored one (d0845), and an active SPS re-sent with other contents
  and then sent again unchanged before the next picture (d0014).

=================== =========== ================= ==================== ===============
kind                unflagged   legal stream or   flagged outside the  no check
                    by model    legal value       scored slice
=================== =========== ================= ==================== ===============
drop_nal            13          11                1                    1
flip_data           8           8                 0                    0
flip_param_set      24          19                5                    0
flip_slice_header   11          7                 4                    0
splice_idr          24          23                1                    0
splice_param_set    5           4                 0                    1
swap_param_set      6           3                 3                    0
all                 91          75                14                   2
=================== =========== ================= ==================== ===============

With the first two groups out of reach, the best figure a decoder can reach on this draw is 90.8 % (the 879 and
the 2 of the third group, of 970), below the 95 % target. The target is kept and the miss is listed in the known
issues.

Figures
-------

The two figures run from their own make targets and print a ``FIGURE`` line with the target beside the value.
A missed target fails the target's run. Neither target is part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Make target
     - Figure
     - Target
   * - perf-ctu
     - cycles from the first commit to the last completion, divided by the luma samples over 4,096 (one 64x64
       CTU), over the inter clips of whole 64x64 CTUs run back to back under the memory model, every picture
       counted, the IRAP pictures included; a picture that is not whole 64x64 CTUs fails the run
     - at most 2,300 cycles per CTU
   * - perf-bins
     - PERF_BINS divided by PERF_CABAC_BUSY after the intra QP 22 clips
     - at least 1.0 bin per busy cycle

Cycles per CTU
~~~~~~~~~~~~~~

``make perf-ctu`` decodes the three clips below as one stream each, one after another, with the job queue kept
full, and compares every picture with ffmpeg's. The memory model draws each read latency from 50 to 400 cycles
and holds a ready in 20 % of the cycles. Each clip is whole 64x64 CTUs, so a CTU is 4,096 luma samples. The
clips come from ``dv/tests/gen_clips.sh`` with x265's defaults for everything not listed (three references
where the row does not say one).

================= ========= ================= ================================== ==============================
clip              size      pictures, output  content                            encoder settings
                            order
================= ========= ================= ================================== ==============================
p8_pan_256x64     256x64    I and 7 P         a 256x64 window of a Mandelbrot    QP 30, CTU 64, minimum CU 8,
                  (4 CTUs)                    zoom moved by (3, 2) samples a     one reference, no B pictures
                                              picture
b8_hier_256x128   256x128   I B B B P B B B P testsrc2                           QP 30, 3 B pictures in a
                  (8 CTUs)                                                       pyramid, fixed GOP
b8_zoom_320x192   320x192   I B B B P B B B P testsrc2 zoomed in by 2 % a        as b8_hier_256x128
                  (15 CTUs)                   picture
================= ========= ================= ================================== ==============================

The figure divides the whole span by all 239 CTUs of the 26 pictures. Beside it the testbench prints figures
without a target, in which each picture takes the cycles from the previous completion to its own: the inter
pictures alone, the IRAP pictures alone and each clip. On the design of commit 8829378, with the simulator's
seeds 1, 2 and 3 (``TOP_SEED``):

========================================= ========================== ===============
figure (make perf-ctu, 8829378)           cycles per 64x64 CTU       target
========================================= ========================== ===============
every picture, IRAP pictures included     2,218.8, 2,224.1, 2,222.3  at most 2,300
inter pictures alone (23)                 2,100.7, 2,103.1, 2,103.6  none
IRAP pictures alone (3)                   3,146.7, 3,174.7, 3,154.7  none
p8_pan_256x64                             3,758.5, 3,775.4, 3,774.3  none
b8_hier_256x128                           1,959.0, 1,961.0, 1,961.0  none
b8_zoom_320x192                           1,992.5, 1,996.7, 1,993.8  none
========================================= ========================== ===============

The target is met on every seed, and every picture matches ffmpeg's. A run took 123 to 132 s of wall time on the
shared machine. The probe ``tb_perf_probe``, which only this target compiles and binds into ``nv_vdec``, prints
where the cycles go. Its counts below are from seed 1, over the cycles in which a later picture of a clip is the
oldest job in flight.

* nv_ctu parses a CU only when its cu, pred, lf and tu outputs all have room. nv_intra's pred and resid FIFOs
  hold 64 records each, so the pred stream is stalled in only 1.8 % of the cycles, and nv_ctu now waits mostly
  on the lf stream to nv_dbf, which is stalled in 33.9 %. The resid stream is stalled in 25.0 %.
* nv_intra takes an inter CU only once every block before it is written, and then takes the CU's prediction
  samples from nv_inter before the next record. The ipred stream moves in 33.6 % of the cycles and the recon
  stream in 36.7 %.
* The reference cache makes 44.1 reads a CTU and holds 6.8 in flight on average, against the 48 that its IDs
  allow, at a mean of 288 cycles from request to last beat. A miss waits at the head of its queue in 7.5 % of
  the cycles and on the watermark in 4.9 %. nv_cabac is busy in 59.6 % of the cycles at 0.86 bins a busy cycle.
* The IRAP pictures take 16.0 % of the cycles for 11.3 % of the CTUs. They carry 2,671 bins a CTU, and nv_cabac
  is busy in 81.3 % of their cycles at 1.04 bins a busy cycle, so they are bound by the arithmetic decoder.
* p8_pan_256x64 is one CTU row high, so the reference reads of each P picture wait on the watermark until the
  picture before it has written its last row, and its 4 CTUs a picture carry the whole gap from one picture's
  last sample write to the next one's first (651 cycles on average over all pictures).

On 81edda4, whose pred and resid FIFOs held 8 records, the same seeds gave 2,750.7, 2,757.8 and 2,747.4, with the
pred stream stalled in 67.6 % of the cycles and 5.0 reads in flight. The same run on 81edda4 with a read latency
of 10 to 20 cycles and no backpressure (``+mem_latency_min=10 +mem_latency_max=20 +mem_backpressure=0``, outside
the target's conditions) gave 2,202.7 cycles a CTU, 2,086.4 for the inter pictures, with 1.5 reads in flight.

Verilator
---------

``make top-verilate`` builds the same testbench with Verilator and runs the register test and three decodes, each
compared with ffmpeg's pictures and the model's. Every task of ``tb_nv_vdec``, ``tb_job_queue`` and
``tb_axil_host`` carries the comment ``/*verilator no_inline_task*/``. Verilator otherwise inlines every test into
the test dispatch, which became a single C++ function of 36 MB that the compiler had not finished after 13
minutes. Verilator reports the module variables used by such tasks as IMPURE, and the build waives it. The model's
C++ is compiled at ``-O0`` (``VERILATOR_OPT``), because at Verilator's default ``-Os`` the build had not finished
after 15 minutes on the shared machine. The model then runs at about 1,000 cycles per CPU second.

The last run of ``make top-verilate`` (VERILATOR_JOBS=3) took 4 minutes 54 seconds. It recompiled only the
changed part of an earlier build, and its Verilator step took 169 s, where a build from nothing took 7 minutes
on the loaded machine. Run times are the wall-clock times that the target prints.

.. list-table::
   :header-rows: 1
   :widths: 20 44 12 12 12

   * - Test
     - Clip and pictures
     - Result
     - Cycles
     - Run time
   * - regs
     - none
     - passed
     - 1,931
     - 3 s
   * - decode_intra8
     - intra8_64x64, 3 pictures
     - passed
     - 29,585
     - 31 s
   * - decode_p8
     - p8_crop_100x60, 4 pictures
     - passed
     - 28,847
     - 32 s
   * - decode_b8
     - b8_wpp_ctu16, 6 pictures
     - passed
     - 30,431
     - 33 s

Every picture of the three decodes was equal to ffmpeg's, and each log gives the model's decode of its clip with
no error.

Coverage
--------

``make coverage`` measures line, branch and cover-point coverage with Verilator. It builds each testbench named in
``COVERAGE_BUILDS`` with ``--coverage-line --coverage-user``: the top level in both builds (large and small) and
the unit testbenches. The top level runs the tests of ``COVERAGE_TESTS`` from the top-level suite and
``full/b8_cra_start`` from the full suite, the small build runs small_regs, small_unmapped and small_unsupported,
and every other testbench runs every test of its unit's suite with its top and its ``-G`` and ``-D`` options.
``dv/bin/coverage_run.py`` starts the builds in the listed order, each with ``VERILATOR_JOBS`` compile jobs (two
when it is 0) and together on up to three quarters of ``COVERAGE_JOBS`` cores (8 by default), and runs the tests of
a build on the other cores as soon as it is built, in the listed order. A test may take 15 minutes. Each test
writes its own data, and the data of a failed test is not merged. ``verilator_coverage`` merges the rest, writes an
annotated copy of every source with a point (``--annotate-min 1``, so a mark flags a count of zero) and an lcov
file, and ``dv/bin/coverage_report.py`` gives the figures of each RTL folder and of the whole and the result of
each cover point. Toggle coverage is not measured, so ``--coverage-underscore`` is not used.

Verilator places two kinds of point. A line point counts the runs of a block of statements and names the source
lines of the block. A branch point counts one arm of an ``if`` or of a conditional operator. The report counts
source lines and branches over every instance of a module:

* a line is a source line named by a line point, and it is hit when one of these points has a non-zero count in
  some instance;
* a branch is a branch point, or a line point that stands for an arm (``if``, ``else``, ``else if`` or a ``case``
  item), and it is hit when its count is non-zero in some instance.

Verilator places no point in code that the build does not elaborate. It does place line points in the bodies of
properties, which do not count as the property is evaluated, and in the bookkeeping kept for assertions. An
exclusion in dv/coverage/exclusions names a file and a line range, or every block from ```ifndef SYNTHESIS`` to
its ```endif``, and gives its reason. Two kinds are excluded: the blocks that synthesis never sees (assertions,
their properties and counters, and the reference renormalization of ``nv_cabac``), and the constant functions
that are called only to give a localparam (field offsets, scan and transform tables, the macro shapes of the RAM
wrappers), which run at elaboration and never while simulating. The report also prints the figures without any
exclusion.

The target is 90 % of the lines and 90 % of the branches of the RTL as a whole. The figures of each folder are
printed beside it. The report fails below the target, on an unhit bin of a test plan cover point, on a bin that the
data does not hold, on a line of the data or of the exclusion file that it cannot parse, on an exclusion that
matches no point and on data without RTL points. A missed target passes only while ``coverage/figures`` is listed
in dv/known_issues, and an unhit bin only while ``coverage/BIN`` is listed, so that CI still runs the measurement
and prints the figures. A test that fails fails the run unless it is listed for its suite, or as
``verilator/UNIT/TEST`` when it fails in Verilator alone. The report lists every line and branch missed, by file
and line, in ``build/top/coverage/missed.txt``.

Every unit testbench is built. Four of them once failed in Verilator alone, each for a cause now mended.
``tb_nv_inter``, ``tb_nv_inter_model``, ``tb_nv_mvd`` and ``tb_nv_mvd_model`` cleared an input's valid at the end of
one record and set it again for the next in the same time step, from two processes, and Verilator applies the
non-blocking assignments to one variable in source order, so every record after the first of a run was lost. The
valid is now driven from one process. ``tb_nv_ram`` filled data words narrower than a multiple of 32 bits past
their top. ``tb_nv_dbf`` failed through the RTL: the last beat of a parameter record in nv_dbf_collect wrote past
the top of its register, which synthesis drops and Verilator stored over the next variable. The beats now land in
a register padded to whole beats, nv_param_shadow, which every unit that keeps a parameter record shares. Also not
run are pic_number_reuse (another testbench top),
random_init (Verilator's random start state draws every variable, the testbench's included, where the simulator
draws only ``nv_vdec``'s registers) and, for run time, the other tests of the top-level suites, among them
streams_16, small_streams_4_isolation, err_fifo_damage, damage_truncate_p8 and split_b8_slices, whose cover points
shorter tests reach.

Results
~~~~~~~

``make coverage`` on commit bf5030c gave 95.8 % of the lines (7,854 of 8,200) and 90.8 % of the branches (6,112 of
6,733) of the RTL, against 90 %, with 1,365 lines and branches excluded, and every cover point of the test plan was
hit. Without the exclusions the figures are 84.0 % of lines and 90.1 % of branches. The run took 950 s
(COVERAGE_JOBS=1, VERILATOR_JOBS=2, every testbench already built by earlier runs, on a shared machine where this
work was held to one process) for 383 tests of 20 builds, and every test passed but the three listed in
dv/known_issues (resid/handoff, intra/throughput_budget and itq/throughput_budget, which miss cycle figures).
Builds from nothing took 2,021 s at two compile jobs each on the same loaded machine, the longest tb_nv_cabac (498
s), the top level and tb_nv_ctu (211 s each). The small build was not timed. A run from nothing on 8 cores was not
timed either, and from these figures it is estimated at 15 minutes, most of it in the builds.

On commit 48d4b39, with the header checks, the concealment fixes and the model's constraint checks merged,
``make coverage`` from nothing (COVERAGE_JOBS=3, beside other runs) gave 96.0 % of the lines (8,070 of 8,406) and
91.4 % of the branches (6,277 of 6,867), every cover point hit, over 401 tests of 20 builds in 1,710 s. nv_axi
(88.9 % and 87.2 %), nv_hdr (85.3 % of branches) and nv_mvd (86.3 % of branches) stay below 90 % on their own.
The testbenches tb_nv_dbf, tb_nv_inter, tb_nv_inter_model, tb_nv_mvd, tb_nv_mvd_model and tb_nv_ram with the
macros were not in that run; they were added back afterwards.

.. list-table::
   :header-rows: 1
   :widths: 14 20 11 20 11 12 12

   * - Folder
     - Lines hit
     - Lines
     - Branches hit
     - Branches
     - Excluded
     - Result
   * - axi
     - 144 of 162
     - 88.9 %
     - 130 of 149
     - 87.2 %
     - 77
     - below 90 %
   * - bsdma
     - 319 of 320
     - 99.7 %
     - 273 of 275
     - 99.3 %
     - 89
     - met
   * - cabac
     - 174 of 176
     - 98.9 %
     - 102 of 107
     - 95.3 %
     - 91
     - met
   * - common
     - 23 of 23
     - 100.0 %
     - 44 of 46
     - 95.7 %
     - 94
     - met
   * - ctl
     - 271 of 275
     - 98.5 %
     - 238 of 247
     - 96.4 %
     - 56
     - met
   * - ctu
     - 1,143 of 1,187
     - 96.3 %
     - 798 of 846
     - 94.3 %
     - 129
     - met
   * - dbf
     - 532 of 538
     - 98.9 %
     - 373 of 388
     - 96.1 %
     - 40
     - met
   * - hdr
     - 2,564 of 2,755
     - 93.1 %
     - 1,828 of 2,192
     - 83.4 %
     - 276
     - below 90 %
   * - inter
     - 482 of 493
     - 97.8 %
     - 298 of 312
     - 95.5 %
     - 61
     - met
   * - intra
     - 723 of 730
     - 99.0 %
     - 603 of 623
     - 96.8 %
     - 104
     - met
   * - itq
     - 254 of 266
     - 95.5 %
     - 255 of 265
     - 96.2 %
     - 53
     - met
   * - mvd
     - 454 of 480
     - 94.6 %
     - 458 of 531
     - 86.3 %
     - 55
     - below 90 %
   * - resid
     - 365 of 376
     - 97.1 %
     - 286 of 307
     - 93.2 %
     - 186
     - met
   * - sao
     - 406 of 419
     - 96.9 %
     - 426 of 445
     - 95.7 %
     - 54
     - met
   * - total
     - 7,854 of 8,200
     - 95.8 %
     - 6,112 of 6,733
     - 90.8 %
     - 1,365
     - met

Verilator placed no point in ``rtl/pkg`` or ``rtl/top``. The folders below 90 % are ``axi`` (the case functions
that map ports to ID classes, whose points Verilator never counted although the functions are called while
simulating), ``hdr`` in branches (range-error arms of the SPS, VUI, short-term RPS and slice-header parsers) and
``mvd`` in branches, whose unit testbenches are not run. The files with the most lines and branches missed are
``rtl/hdr/nv_hdr_slice_tail.sv`` (67), ``rtl/hdr/nv_hdr_sps.sv`` (66), ``rtl/hdr/nv_hdr_vui.sv`` (62) and
``rtl/mvd/nv_mvd_pu.sv`` (41).

Cover points
------------

These are the points the suite is built to reach. Each is collected by the covergroups of
``dv/tb/tb_nv_vdec_cover.sv``, which watches the ports of ``nv_vdec`` and counts the pictures that the host
model writes out. A point is hit when each of its bins has a non-zero count in ``make coverage``, and the second
column names a test of that run that hits each bin. The bin of the dropped error record counts a non-zero read of
ERR_DROPPED, so the host's own write of that register (regs) hits it too, besides the drops of err_fifo_full.

.. list-table::
   :header-rows: 1
   :widths: 34 24 42

   * - Point
     - Reached by
     - Bins
   * - commit refused into a full queue
     - queue_full
     - ``cg_status.refused.commit_refused``
   * - error FIFO full, record dropped and counted
     - err_fifo_full
     - ``cg_status.dropped.counted``
   * - read and write of one register in one cycle
     - same_cycle
     - ``cg_host.same_cycle.read_and_write``
   * - register access and commit in the first cycle after reset
     - reset_traffic
     - ``cg_host.first_access.access``, ``cg_host.first_commit.commit``
   * - reset with reads in flight
     - reset_traffic
     - ``cg_host.reset_reads.in_flight``
   * - DECERR on a descriptor read
     - err_fifo_full
     - ``cg_descriptor.decerr.decerr``
   * - job-limit expiry in the front end
     - job_limit
     - ``cg_error.job_limit.expired``, ``cg_completion.status_kind.aborted``
   * - completion statuses decoded, no picture and aborted
     - decode_intra8, err_fifo_full, job_limit
     - ``cg_completion.status_kind.decoded``, ``cg_completion.status_kind.no_picture``, ``cg_completion.status_kind.aborted``
   * - completion status skipped RASL
     - full/b8_cra_start
     - ``cg_completion.status_kind.skipped_rasl``
   * - damaged picture with concealed CTUs
     - damage_truncate
     - ``cg_completion.concealment.damaged_concealed``
   * - UNSUPPORTED for buffer size and for bit depth
     - params_only, small/small_unsupported
     - ``cg_error.unsupported.buffer_size``, ``cg_error.unsupported.bit_depth``
   * - NV12 and P010 output, non-zero conformance window
     - decode_intra8, decode_intra10, decode_p8
     - ``cg_output.format.nv12``, ``cg_output.format.p010``, ``cg_window.window.cropped``
   * - pictures reordered for output (B hierarchies)
     - decode_b8
     - ``cg_completion.reorder.earlier_poc``
   * - access unit split over several buffers at odd addresses
     - decode_split
     - ``cg_descriptor.layout.not_last_x_odd``
   * - read data of different IDs interleaved
     - decode_split
     - ``cg_read.interleaved.other_id``
   * - every stream of the build in use
     - err_fifo_full
     - ``cg_completion.streams.every_stream``

A register read is matched to its address in handshake order, and a completion or error record is sampled at the
write of COMP_POP or ERR_POP from the words read before it. A completion counts as reordered when its POC is
below that of the stream's previous decoded picture since the last IRAP picture. A descriptor is a read of ID 1
inside the testbench's descriptor region, its bytes 0 to 7 giving the buffer address and bit 0 of bytes 12 to 15
the LAST flag. The UNSUPPORTED bins take the detail codes of ``nv_hdr`` (9 and 10 for the SPS picture size, 165
for the activation check against the job's buffers, 13 and 14 for the bit depths).

Proofs and deliberate test bugs
-------------------------------

``make formal`` runs eight proofs with SymbiYosys. Each checker is a small module that drives one unit or
sub-module at small sizes, keeps its own picture of what the specification allows, and states the properties as
immediate assertions, because the formal front end reads no other kind. A cover task beside each bounded proof
shows that its depth reaches the case named. The same properties run as concurrent assertions in checkers bound
into the unit (dv/formal/ctl, axi and inter, files ending in ``_sva.sv``), which the unit's testbench and the
top-level testbench load, so every simulation checks them on real traffic.

.. list-table::
   :header-rows: 1
   :widths: 16 44 22 18

   * - Proof
     - Properties
     - Sizes
     - Depth and result
   * - ring order (nv_bsdma)
     - bytes leave the ring in the order written (nv_bsdma unit document)
     - 2-word ring
     - 10 and 12 cycles, passes
   * - renormalization (nv_cabac)
     - the single-step engines equal the iterative loops
     - combinational
     - unbounded, passes
   * - jobs (nv_ctl_jobs)
     - every accepted job goes to the front end once and completes once, oldest first, under its own tag and
       stream, including behind a killed job of another stream; a queue is refused only when 16 jobs are held;
       a finished oldest job completes within 6 cycles once the completion FIFO has room and no event of it is
       in flight, and a queued job is loaded within 8 cycles of a free front-end record; the record's error
       count holds every event counted for the job, and no event is counted against a slot after its record
       was built or while it holds no job
     - 16 slots, JOB_LIMIT below 48
     - 22 cycles, passes
   * - err_fifo (nv_ctl_err)
     - every event is recorded once or counted as dropped and settles within 2 x sources + 4 quiet cycles, the
       records of one source leave in the order of the events, with their source and class, and the FIFO count
       equals the records pushed and not read
     - 2 sources, 2-record FIFO, 8 events
     - 13 cycles, passes
   * - axi_read (nv_axi_rd)
     - every beat reaches the port that asked, two cycles after the bus and only that port, in request order
       per ID with its last and error flags, error data cleared, bursts in request order under their class's
       ID, and no ID beyond its class's credits
     - 5 ports, IDs 0, 1, 2, 8 and 9, bursts of 1 or 2 beats
     - 11 cycles, passes
   * - axi_write (nv_axi_wr)
     - bursts go out in request order per port, and a beat outside the windows of its port and job has its
       strobes cleared
     - 3 ports, 4-beat buffers, 2 job slots, addresses and windows below 8 KB
     - 8 cycles, passes
   * - axi_write_beats (nv_axi_wr)
     - the same bounds and WLAST on later beats and bursts, and a beat inside its windows keeps its strobes,
       with the request ports replaced by ones whose bursts are buffered from the start (formal_axi_wport)
     - 3 ports, 2 job slots, bursts of 1 to 4 beats, addresses and windows below 16 KB
     - 9 cycles, passes
   * - inter_cache (nv_inter_cache)
     - a miss never takes a locked line, a line is valid and ready only after a fill without error, no lookup
       hits a line of a released picture number, the oldest block never waits for the caps and finds a free way
       for every miss, and every read answers a queued miss within its ID's credits
     - 2 block slots, 8 sets of 2 ways, 2 credits per ID, blocks of at most 8x8 in pictures of at most 64x16
       with four picture numbers
     - 15 cycles, passes

The jobs environment lets the header parser send a decoded picture's information a second time, up to the
picture's completion and also in the cycle of a progress pulse of the same job. Its error path raises a slot's
in-flight flag only for a held job that has not finished, keeps it up while the slot's count is added to, and
adds at most 2 a cycle, which is the rule that the error manager and nv_axi keep for every unit's events. The err_fifo proof is shallow: 13 cycles let the settling property follow events of the first four cycles only,
and a step more took four times as long. The axi_write proof reaches only the first beat on W, at its last
cycle, as one cycle more took three minutes. axi_write_beats takes the request ports out, so that a granted
burst's beats are read at once, and reaches a later beat of a burst and a second burst's beat at cycle 7. A cover of
a burst's fourth beat, run once beside them, was not reached in 9 cycles. Its ports offer any legal burst at any time and any strobes, which covers what the
real ports offer, and the order of requests is left to axi_write. Both environments load each slot's windows
once, before its writes, so a reload racing a write is left to the simulation. The read proof uses five of the eleven IDs, so
the 64-burst bound follows from the per-class credits, not from a proof over all IDs. The concurrent checkers
have no such limits.

The inter_cache proof runs nv_inter_cache with its caps and fill parts on a copy of nv_inter_pkg whose sizes
``dv/formal/inter/run`` reduces (2 block slots, 2 ways, 2 credits per ID, and footprint bounds of 2 lines a set
and 12 in all, which the harness's blocks keep to). The data RAMs hold no data, because no property reads a
sample. The filters are replaced by a model that takes the blocks in order, list 0 before list 1, unlocks any
ready line of its job at any time and ends the job once every line of its footprint is ready. The memory answers
each ID's reads in order and may end a read after any number of beats. Both allow more than the design's filters
and eight-beat reads do, which keeps fills short enough for the depth. 15 cycles reach a lookup after a release,
a young block held by the caps and a block that becomes the oldest during its walk (covers below), and a step
more took over five minutes. The
bookkeeping of fills and released lines (nv_inter_cache_track) is shared with nv_inter_cache_sva, as that of the
job queue (nv_ctl_jobs_model) is shared with nv_ctl_jobs_sva.

Each concurrent checker was seen to fire: a bound tightened or a condition inverted in the jobs, error, cache,
read and write checkers failed the completion, errors, basic8 and (for both nv_axi checkers) basic tests. Two faults planted in copies of the RTL made the proofs fail: a
completion started for a job that had not finished (jobs, a_done_order at cycle 8), a completion started while
an event of the job was in flight (jobs, a_done_errors) and an arrival mask popped
before all of its events were taken (err_fifo, a_settled at cycle 10). Four more made the inter_cache proof
fail: every way taken as free of locks (a_victim_free at cycle 10), an errored fill left valid (a_valid_clean at
cycle 10), a release that drops no line (a_no_stale_hit at cycle 14) and the caps applied to the oldest block
(a_oldest_admitted at cycle 13). A beat address that does not step through its burst passes axi_write_beats'
bounds property, because it only drops more beats, and fails a_kept at cycle 7, which nv_axi_wr_sva now checks
as well.

``make formal-cover`` runs the cover tasks beside the bounded proofs. Each cover was reached within the proof's
depth, at the cycle given.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Proof
     - Cover
     - Reached at
   * - jobs
     - a full queue; a completion and a commit into the same slot; a completion, a kill and a front-end job of
       another stream in one cycle
     - 17, 17, 21
   * - err_fifo
     - a record dropped at a full FIFO; a record of source 1 read after the second of source 0
     - 6, 10
   * - axi_read
     - a class at its credits taking a beat; beats of two IDs interleaved
     - 7, 6
   * - axi_write
     - a beat outside its windows; a beat written
     - 7, 7
   * - axi_write_beats
     - a beat after a burst's first outside its windows; a beat of a second burst
     - 7, 7
   * - inter_cache
     - a miss beside a locked way of its set; a fill ending clean; a fill ending with an error; a lookup of a
       released picture number that misses while lines of that number keep their tags; a young block held by the caps; a block that became the oldest
       during its walk and misses
     - 7, 9, 9, 14, 13, 9

Figures, measured on a machine shared with other jobs (load average about 45 on 8 cores), so the times are
upper bounds. ``make formal`` now starts the longest proofs first. It was timed with FORMAL_JOBS at 2, not at the
default of 4 that CI uses:

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Make target
     - Figure
     - Value
   * - formal
     - jobs, err_fifo and axi_read, one at a time (commit 006fa51)
     - 215, 65 and 134 s
   * - formal
     - axi_write (commit ca89052)
     - 22 s
   * - formal
     - jobs with the shared queue model (commit 69a3607)
     - 102 s
   * - formal
     - inter_cache (commit f948a8a)
     - 219 s
   * - formal
     - axi_write_beats (commit 9c37e8d)
     - 135 s
   * - formal
     - all eight proofs with FORMAL_JOBS at 2, in the order of that commit (commit 4768d99): axi_write_beats
       239 s, inter_cache 228 s, ring_order 222 s, jobs 114 s, axi_read 28 s, axi_write 26 s, renorm 18 s,
       err_fifo 11 s
     - 515 s
   * - formal-cover
     - inter_cache's six covers, one after another (the harness of commit f948a8a before its bookkeeping moved
       into nv_inter_cache_track)
     - 701 s
   * - formal
     - inter_cache, axi_write_beats, jobs, axi_read, axi_write and err_fifo, FORMAL_JOBS at 2, on the merge of
       main at 7ffa96f and commit 4768d99, all passing
     - 417 s
   * - formal-cover
     - inter_cache's six covers on the same merge, reached at the cycles given above
     - 660 s
   * - mutants
     - mutants killed, of 30, with m35 survived and waived (commit b35b7b3, one suite at a time, 5 minutes)
     - 29 killed
   * - mutants
     - the two eqy runs of m35, both passing (the script of commit 16cb632, 3 minutes)
     - m35 equivalent
   * - mutants
     - the 17 rows whose files changed, on main at 7ffa96f with this table and offset_at_end
       (ONLY_MUTANTS, one suite at a time, 6 minutes with the m35 proofs)
     - 16 killed, m35 equivalent
   * - mutants
     - m42 again on main at ef8742e, whose nv_cabac.sv changed after that run (ONLY_MUTANTS, with the m35 proofs)
     - m42 killed by offset_at_end
   * - mutants
     - f01 and f02 of dv/mutants/found.tsv, each on the top-level tests of its row, on main at 7167d68 with this
       table (``ONLY_MUTANTS="f01 f02"``, run.py alone, 49 s)
     - f01 killed by poc_wrap, f02 by decode_intra8

The deliberate test bugs are listed in dv/mutants/mutants.tsv (30 rows, drawn by ``make mutants-draw``). m26 left
the table when the header checks moved its line more than 50 lines from where it was drawn, and the next draw
added m40 (an aborted CTB's K_CTU on nv_mvd's edge stream), which survived the nv_mvd suite until its testbench
checked the framing of the three output streams; ctb32 now kills it. m16 left in the same way when nv_sao_region's
CTB geometry became a register and its line changed, and the next draw added m41 (nv_cabac's regular engine),
which basic kills. m20 and m28 left when nv_hdr's field reader became packed types and the text of both lines
changed, and the next draw added m42 and m43, both in nv_cabac. basic kills m43. m34's line moved 56 lines down with nv_hdr's grey list entries, past the 50 lines around the drawn line that the runner searches, so ``make mutants`` reported it gone. Its text is unchanged, so the row keeps its test bug at the new line number (258), where clip_b10_aq_qp_delta kills it (``ONLY_MUTANTS=m34 make mutants``). m42 (``need >= avail`` for
the class of an initialization error) survived the nv_cabac suite, because it differs only when the 9 bits of
an initialization end exactly at the end of the NAL unit, and nv_ctu always aligns before an initialization, so
that never happens in a stream. The unit test offset_at_end now reads such an initialization after a 7-bit raw
read and kills it.
``make mutants`` applies each to a copy of the RTL and runs the unit's suite on it, and a failing test counts as
a kill only once it passes on the same copy with the line restored.

dv/mutants/found.tsv holds one-line faults that passed every per-landing check when they were tried, and
``make mutants`` runs them too. f01 makes every NAL unit type but RASL_N count as RASL in nv_hdr's choice of
prevTid0Pic, so the POC derivation keeps its first prevTid0Pic, and poc_wrap and poc_prev_tid0 were added for
it. f02 closes the reference copy's band before the row in place 7 of a tile rather than before place 0, which
leaves the same bytes in memory in one more burst a tile, and the band check of the memory model was added for
it. Both rows are of unit top, so each runs only the top-level tests that its row names. ``make mutants`` then proves m35 equivalent
with eqy (dv/mutants/m35/run), the only survivor, which stays listed in dv/mutants/waivers with that proof as its
reason.

Unit suites against planted faults
----------------------------------

Every test of a unit suite must fail on at least one fault of the unit it names. The faults of
dv/mutants/faults.tsv are deliberate test bugs. Each is applied to a copy of the design under build/faults and
never to the product. Most were planted by hand (an output bit inverted, an input held back, a check or a
handshake dropped), and the rows named mNN repeat lines of the mutant table as it stood on 10f1cd9.
The runs below were made on the design of 10f1cd9. The text of six rows (h03, h04, h06, m20, s02 and b03) was later moved to where the merged design holds the same lines (nv_hdr_err, the list damage of nv_hdr_dpb, nv_hdr_sps's packed reader, nv_sao_burst and nv_bsdma_fetch), and those six have not been run on it. ``make faults`` runs, for each unit, the suite on an unchanged copy and then each fault of the unit in table
order on the tests that pass unchanged and that no earlier fault has failed. A test is therefore listed with the
first fault that failed it, and a fault late in the table may have run on a few tests only. A failed check, an
assertion or the testbench's cycle watchdog counts as a fail. A copy that does not build and a test stopped
after 600 s of wall-clock time do not, and neither happened in these runs. Some faults were also run over the
whole suite, to see whether the tests react to the rule each one is written for, and the second table of each
unit gives how many tests each fault ran and failed.

The figures were measured with ``dv/mutants/faults.py``, one fault at a time in the order that ``make faults``
uses, on the design and testbenches of commit 10f1cd9, and for nv_sao on the testbench of commit 3e83e43, whose
P010 check is described below. ``make faults`` was run as a whole for nv_ctl and nv_cabac only, with the same
result. Tests listed in dv/known_issues fail without a fault and are counted apart.

.. list-table::
   :header-rows: 1
   :widths: 16 14 24 24 22

   * - Unit
     - Tests
     - Failed by a fault
     - Failing unchanged
     - Failed by none
   * - nv_hdr
     - 92
     - 92
     - 0
     - 0
   * - nv_intra
     - 72
     - 71
     - 1
     - 0
   * - nv_itq
     - 71
     - 70
     - 1
     - 0
   * - nv_inter
     - 55
     - 55
     - 0
     - 0
   * - nv_ctu
     - 49
     - 49
     - 0
     - 0
   * - nv_mvd
     - 46
     - 46
     - 0
     - 0
   * - nv_sao
     - 27
     - 27
     - 0
     - 0
   * - nv_resid
     - 23
     - 22
     - 1
     - 0
   * - nv_ctl
     - 17
     - 17
     - 0
     - 0
   * - nv_dbf
     - 14
     - 14
     - 0
     - 0
   * - nv_bsdma
     - 11
     - 11
     - 0
     - 0
   * - nv_axi
     - 10
     - 10
     - 0
     - 0
   * - nv_cabac
     - 9
     - 9
     - 0
     - 0
   * - all
     - 496
     - 493
     - 3
     - 0

No test was found that asserts nothing or cannot fail, so none was removed. One check was made stricter
(nv_sao, below), and the weaknesses that the runs showed are given with each unit.

nv_hdr
~~~~~~

Every test but the two refused streams decodes at least one slice header and compares its fields with
ffmpeg's header trace, so h01 alone fails 90 of the 92 tests. To see whether the tests also react to the rule each one is
written for, h03, h04, m20 and m34 were run over the whole suite. h04 (damage of a reference in the DPB not
taken over) fails damage_from_dpb and damage_hier only, m34 fails 30 tests and m20 fails 90. h03 (the error
event's NAL offset one too large) fails 15 tests. Thirteen tests that expect error events pass with it
(duplicate_slice, first_flag_cleared, hrd_vps, hrd_vui, lost_header, missing_ref, repeated_segment,
segment_after_failed_first, sps_change_mid_cvs, sps_too_big, sps_vui_change_mid_cvs, tiles_sps_change and
truncated_header), because their expected events give the class and order but no NAL offset, so the offset of
those events is checked nowhere in the suite.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - clip_b10_aq_qp_delta, clip_b10_hier_72x40, clip_b10_sao_tmvp, clip_b8_amp, clip_b8_aq_qp_delta, clip_b8_cip, clip_b8_cra_start, clip_b8_cu_lossless, clip_b8_custom_lists, clip_b8_hier_200x120, clip_b8_nowpp_ctu32, clip_b8_offsets_deblock, clip_b8_open_gop, clip_b8_refs4_ctu16, clip_b8_scaling_tskip, clip_b8_slices, clip_b8_tu_depth, clip_b8_weighted, clip_b8_wpp_ctu16, clip_intra10_64x64, clip_intra10_72x40, clip_intra10_qp22, clip_intra8_200x120, clip_intra8_64x64, clip_intra8_cip, clip_intra8_ctu16, clip_intra8_ctu32_tskip, clip_intra8_custom_lists, clip_intra8_lossless, clip_intra8_nosao_nodbk, clip_intra8_nosignhide, clip_intra8_qp22, clip_intra8_scaling, clip_p10_72x40, clip_p10_weighted, clip_p8_200x120, clip_p8_crop_100x60, clip_p8_weighted, sps_largest, pps_neighbour, tiles_sps_change, lost_header, slow_consumer, random_state, random_state_largest, reset_mid_traffic, reset_during_write, kill_before_start, two_streams, two_streams_cra, two_streams_largest, missing_ref, duplicate_slice, truncated_header, repeated_segment, small_build_two_streams, segments, tb_sizes, numbers_reused, numbers_new_sequence, damage_from_dpb, damage_in_flight, damage_hier, hrd_vps, hrd_vui, wide_sps, sps_change_mid_cvs, sps_resent, sps_change_at_idr, segment_after_failed_first, first_flag_cleared, temporal_id_zero, pps_change_in_picture, pps_change_in_idr, pps_resent_in_picture, pps_change_between_pictures, sps_vui_change_mid_cvs, sps_vui_resent, temporal_id_rules, slice_alignment, trailing_bits, picture_constants, dependent_after_refused, level_limits, first_header_fails, poc_in_dpb, reference_temporal_id, collocated_picture, leading_trailing_poc, rps_size
     - h01
     - slice QP on the slice stream with its low bit inverted
   * - sps_too_big, small_build_refuses_10bit
     - h06
     - every failed check reported as a syntax range error

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - h01
     - slice QP on the slice stream with its low bit inverted
     - nv_hdr_params.sv
     - 92, 90
   * - h02
     - picture information POC one too large
     - nv_hdr_seq.sv
     - 2, 0
   * - h03
     - error event NAL offset one too large
     - nv_hdr_ctl.sv
     - 92, 15
   * - h04
     - damage of a completed reference in the DPB not taken over
     - nv_hdr_dpb.sv
     - 92, 2
   * - h05
     - PPS Cb QP offset dropped from the picture parameters
     - nv_hdr_params.sv
     - 2, 0
   * - h06
     - every failed check reported as a syntax range error
     - nv_hdr_ctl.sv
     - 2, 2
   * - m20
     - mutant m20 of the mutant table (plus-to-minus)
     - nv_hdr_sps.sv
     - 92, 90
   * - m34
     - mutant m34 of the mutant table (zero-to-one)
     - nv_hdr_dpb.sv
     - 92, 30

h07 to h13 are slips of the check of BLA and CRA pictures with a current reference, in nv_hdr_seq and
nv_hdr_err. They stand ahead of h01 in the table, so that ``make faults`` runs them on the tests of that check
before h01 fails those tests. Each was run alone over the whole suite of 122 tests with ``dv/mutants/faults.py``
on the design of b447343, and fails exactly the tests below.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Fault
     - Change
     - Tests failed
   * - h07
     - record raised for every slice segment of the picture, not only the first
     - cra_used_two_slices
   * - h08
     - record raised for every independent slice segment of the picture
     - cra_used_two_slices
   * - h09
     - BLA_W_RADL and BLA_N_LP pictures left out of the check
     - bla_w_radl_used, bla_n_lp_used
   * - h10
     - BLA_N_LP pictures left out of the check
     - bla_n_lp_used
   * - h11
     - record raised only when exactly one entry is used
     - cra_used_two_entries
   * - h12
     - detail 81 in place of 80
     - the ten tests with a SYNTAX_RANGE record (cra_used_slice_rps, cra_used_sps_rps, cra_used_long_term,
       cra_used_long_term_sps, cra_used_two_entries, cra_used_two_slices, bla_used, bla_w_radl_used,
       bla_n_lp_used, cra_first_used)
   * - h13
     - detail taken from the missing POC
     - the same ten tests

``make faults FAULT_UNITS=hdr`` on the design of ad14051 passes all 122 tests on the unchanged copy, and each of
them fails on a fault: cra_used_two_slices first on h07, bla_w_radl_used and bla_n_lp_used on h09,
cra_used_two_entries on h11, the other six tests with a SYNTAX_RANGE record on h12, sps_too_big on h03,
small_build_refuses_10bit on h06, and the remaining 110 on h01.

nv_intra
~~~~~~~~

The throughput tests compare record kinds and the CTU records only, not samples, and hold the CTU to the
stage limit of 2,300 cycles (869 and 2,128 cycles unchanged). A residual FIFO held back every other cycle (i02)
took them to 1,351 and 2,225 cycles and passed both, so a loss of up to half the residual rate goes unseen by
them. i03, which holds the three input FIFOs back three cycles in four, fails both (2,368 and 3,840 cycles). i04 (the inter sample writer ignoring K_ABORT on the
prediction stream), run over the whole suite, passes every test, abort_inter and restart_corner among them.
Whether that input changes the output of any legal stream, or the fault is equivalent, was not looked into.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - throughput, throughput_small
     - i03
     - input FIFOs held back three cycles in four
   * - throughput_budget
     - (fails unchanged)
     - listed in dv/known_issues, so no fault can be shown
   * - clip_b10_aq_qp_delta, clip_b10_hier_72x40, clip_b10_sao_tmvp, clip_b8_amp, clip_b8_aq_qp_delta, clip_b8_cip, clip_b8_cra_start, clip_b8_cu_lossless, clip_b8_custom_lists, clip_b8_hier_200x120, clip_b8_nowpp_ctu32, clip_b8_offsets_deblock, clip_b8_open_gop, clip_b8_refs4_ctu16, clip_b8_scaling_tskip, clip_b8_slices, clip_b8_tu_depth, clip_b8_weighted, clip_b8_wpp_ctu16, clip_intra10_64x64, clip_intra10_72x40, clip_intra10_qp22, clip_intra8_200x120, clip_intra8_64x64, clip_intra8_cip, clip_intra8_ctu16, clip_intra8_ctu32_tskip, clip_intra8_custom_lists, clip_intra8_lossless, clip_intra8_nosao_nodbk, clip_intra8_nosignhide, clip_intra8_qp22, clip_intra8_scaling, clip_p10_72x40, clip_p10_weighted, clip_p8_200x120, clip_p8_crop_100x60, clip_p8_weighted, clip_writer_bitdepth_mixed, clip_writer_conf_window, clip_writer_ctb16, clip_writer_ctb32, clip_writer_ctb64_edges, clip_writer_deblock_sao, clip_writer_inter_b, clip_writer_inter_basic, clip_writer_inter_ltr, clip_writer_intra_basic, clip_writer_intra_main10, clip_writer_minmax_tu, clip_writer_output_flags, clip_writer_pcm_bypass, clip_writer_pps_replace, clip_writer_qp_delta, clip_writer_scaling_lists, clip_writer_slices_dependent, clip_writer_sub_layers, clip_writer_tiles_explicit, clip_writer_tiles_uniform, clip_writer_weighted, clip_writer_wpp, clip_writer_wpp_narrow, backpressure, backpressure_inter, reset_mid, random_state, abort_intra, abort_inter, restart_corner
     - i01
     - reconstructed sample inside the range with its low bit inverted

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - i01
     - reconstructed sample inside the range with its low bit inverted
     - nv_intra_tu.sv
     - 72, 70
   * - i02
     - resid FIFO output held back every other cycle
     - nv_intra.sv
     - 2, 0
   * - i03
     - input FIFOs held back three cycles in four
     - nv_intra.sv
     - 2, 2
   * - i04
     - the inter sample writer ignores K_ABORT on the prediction stream
     - nv_intra.sv
     - 72, 1

nv_itq
~~~~~~

q01 fails every test. Run over the whole suite, q04 (scaled coefficients no longer saturated) fails 28 tests,
saturation among them, and q03 (the second transform pass no longer saturated) fails 17 tests, all of them
writer clips, throughput_budget and random_state, but not saturation. Its DC blocks at the coefficient limits
stay inside 16 bits after the second pass, so saturation checks the dequantizer's clip and not the transform's.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - throughput, throughput_small, saturation, clip_b10_aq_qp_delta, clip_b10_hier_72x40, clip_b10_sao_tmvp, clip_b8_amp, clip_b8_aq_qp_delta, clip_b8_cip, clip_b8_cra_start, clip_b8_cu_lossless, clip_b8_custom_lists, clip_b8_hier_200x120, clip_b8_nowpp_ctu32, clip_b8_offsets_deblock, clip_b8_open_gop, clip_b8_refs4_ctu16, clip_b8_scaling_tskip, clip_b8_slices, clip_b8_tu_depth, clip_b8_weighted, clip_b8_wpp_ctu16, clip_intra10_64x64, clip_intra10_72x40, clip_intra10_qp22, clip_intra8_200x120, clip_intra8_64x64, clip_intra8_cip, clip_intra8_ctu16, clip_intra8_ctu32_tskip, clip_intra8_custom_lists, clip_intra8_lossless, clip_intra8_nosao_nodbk, clip_intra8_nosignhide, clip_intra8_qp22, clip_intra8_scaling, clip_p10_72x40, clip_p10_weighted, clip_p8_200x120, clip_p8_crop_100x60, clip_p8_weighted, clip_writer_bitdepth_mixed, clip_writer_conf_window, clip_writer_ctb16, clip_writer_ctb32, clip_writer_ctb64_edges, clip_writer_deblock_sao, clip_writer_inter_b, clip_writer_inter_basic, clip_writer_inter_ltr, clip_writer_intra_basic, clip_writer_intra_main10, clip_writer_minmax_tu, clip_writer_output_flags, clip_writer_pcm_bypass, clip_writer_pps_replace, clip_writer_qp_delta, clip_writer_scaling_lists, clip_writer_slices_dependent, clip_writer_sub_layers, clip_writer_tiles_explicit, clip_writer_tiles_uniform, clip_writer_weighted, clip_writer_wpp, clip_writer_wpp_narrow, backpressure, abort_intra, abort_inter, reset_mid, random_state
     - q01
     - low bit of every output record inverted
   * - throughput_budget
     - (fails unchanged)
     - listed in dv/known_issues, so no fault can be shown

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - q01
     - low bit of every output record inverted
     - nv_itq.sv
     - 71, 71
   * - q03
     - second transform pass no longer saturates at 16 bits
     - nv_itq_pass.sv
     - 71, 17
   * - q04
     - scaled coefficients no longer saturate at 16 bits
     - nv_itq_dequant.sv
     - 71, 28

nv_inter
~~~~~~~~

clip_writer_tiles_explicit is an intra-only clip, so it checks no prediction sample (0 PUs) and can fail only
on the framing of the record stream or an error event. n02, which turns the K_PIC_END records into another kind,
stops it at the watchdog. Run over the whole suite, n03 (a reference fill no longer waits for the
sample watermark) fails watermark, wm_third and wm_own and nothing else, and n04 (BUS events never raised)
fails bus_error alone.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - basic8, basic10, far, bi_same, weighted8, weighted10, grey, watermark, release_reuse, bus_error, reset_mid, abort, wm_third, wm_own, random_state, perf_bi16, perf_bi8, perf_pu64, perf_random, clip_b10_aq_qp_delta, clip_b10_hier_72x40, clip_b10_sao_tmvp, clip_b8_amp, clip_b8_aq_qp_delta, clip_b8_cip, clip_b8_cra_start, clip_b8_cu_lossless, clip_b8_custom_lists, clip_b8_hier_200x120, clip_b8_nowpp_ctu32, clip_b8_offsets_deblock, clip_b8_open_gop, clip_b8_refs4_ctu16, clip_b8_scaling_tskip, clip_b8_slices, clip_b8_tu_depth, clip_b8_weighted, clip_b8_wpp_ctu16, clip_p10_72x40, clip_p10_weighted, clip_p8_200x120, clip_p8_crop_100x60, clip_p8_weighted, clip_writer_bitdepth_mixed, clip_writer_ctb16, clip_writer_ctb32, clip_writer_inter_b, clip_writer_inter_basic, clip_writer_inter_ltr, clip_writer_slices_dependent, clip_writer_tiles_uniform, clip_writer_weighted, clip_writer_wpp, clip_writer_wpp_narrow
     - n01
     - low bit of every prediction record inverted
   * - clip_writer_tiles_explicit
     - n02
     - top bit of every output record's kind inverted, so framing records arrive as other kinds

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - n01
     - low bit of every prediction record inverted
     - nv_inter.sv
     - 55, 54
   * - n02
     - top bit of every output record's kind inverted, so framing records arrive as other kinds
     - nv_inter.sv
     - 1, 1
   * - n03
     - reference fill no longer waits for the sample watermark of a picture in flight
     - nv_inter_fill.sv
     - 55, 3
   * - n04
     - BUS error events of failed reference reads never raised
     - nv_inter_fill.sv
     - 55, 1

nv_ctu
~~~~~~

c01 fails every test. Run over the whole suite, c05 (the bit offset of a parse error one too large) fails
entry_overrun only. The testbench compares an event's bit offset only where the test expects a nonzero one or
the class is CTU_BITS, so each other error test either expects no offset or takes its event through another
assignment of the offset in nv_ctu_decode. Which of the two holds for each test was not looked into.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - intra_split, edge_split, inter, qp_delta, qp_delta_10bit, pcm, wpp_narrow, wpp_wide, tiles, sao, transquant_bypass, dependent, abort_conceal, watchdog, kill, end_of_slice, end_of_picture, wide, entry_mismatch, entry_overrun, mvd_range, trailing, end_of_subset, syntax_range, init_errors, intra_split_bp, edge_split_bp, inter_bp, qp_delta_bp, pcm_bp, tiles_bp, abort_conceal_bp, sao_bp, wpp_wide_bp, kill_bp, sao_luma8_chroma10, sao_luma10_chroma9, ctu_bits_under, ctu_bits_over, clip_intra8_64x64, clip_intra10_72x40, clip_p8_200x120, clip_b8_hier_200x120, clip_b10_sao_tmvp, clip_b8_wpp_ctu16, clip_writer_tiles_uniform, clip_writer_pcm_bypass, clip_writer_slices_dependent, clip_b8_amp_bp
     - c01
     - low bit of every CU record inverted

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - c01
     - low bit of every CU record inverted
     - nv_ctu.sv
     - 49, 49
   * - c05
     - bit offset of a parse error event one too large
     - nv_ctu_decode.sv
     - 49, 1

nv_mvd
~~~~~~

v01 fails every test but clip_writer_tiles_explicit, an intra-only clip that v02 (edge records) fails. Run
over the whole suite, v04 (the collocated fetch no longer waits for the motion-field watermark) fails the four
watermark tests col_wm_error, col_drop, col_third and col_own and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - p_slice, b_slice, ctb32, col_wm_error, random_state, throughput, col_prefetch, col_drop, col_third, col_own, conceal_whole, clip_b10_aq_qp_delta, clip_b10_hier_72x40, clip_b10_sao_tmvp, clip_b8_amp, clip_b8_aq_qp_delta, clip_b8_cip, clip_b8_cra_start, clip_b8_cu_lossless, clip_b8_custom_lists, clip_b8_hier_200x120, clip_b8_nowpp_ctu32, clip_b8_offsets_deblock, clip_b8_open_gop, clip_b8_refs4_ctu16, clip_b8_scaling_tskip, clip_b8_slices, clip_b8_tu_depth, clip_b8_weighted, clip_b8_wpp_ctu16, clip_p10_72x40, clip_p10_weighted, clip_p8_200x120, clip_p8_crop_100x60, clip_p8_weighted, clip_writer_ctb16, clip_writer_ctb32, clip_writer_inter_b, clip_writer_inter_basic, clip_writer_inter_ltr, clip_writer_slices_dependent, clip_writer_tiles_uniform, clip_writer_weighted, clip_writer_wpp, clip_writer_wpp_narrow
     - v01
     - low bit of every motion record inverted
   * - clip_writer_tiles_explicit
     - v02
     - low bit of every edge record inverted

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - v01
     - low bit of every motion record inverted
     - nv_mvd.sv
     - 46, 45
   * - v02
     - low bit of every edge record inverted
     - nv_mvd.sv
     - 1, 1
   * - v04
     - collocated fetch no longer waits for the motion-field watermark
     - nv_mvd_col.sv
     - 46, 4

nv_sao
~~~~~~

The suite compared a P010 sample only through its top bits, so a fault that wrote the bits below the sample
(s01, the lowest data bit of each beat) passed every 10-bit test. The testbench now requires those bits to be
zero in the written picture and in the reference copy, and the table was measured with that check. Run over the
whole suite, s04 (SAO taking neighbours across a tile edge whatever loop_filter_across_tiles says) fails
tiles_across_off and dbf_sao_tiles.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - deblock_sao, intra8_partial_ctb64, b8_hier_stall, intra_main10, ctb16, slices_dependent, pcm_bypass, wpp, tiles_across_off, tiles_across_on, tiles_explicit, dbf_sao_intra8, dbf_sao_tiles
     - m36
     - mutant m36 of the mutant table (plus-to-minus)
   * - sao_tmvp_10bit, concealed_ctus, bitdepth_mixed, dbf_sao_10bit, write_ctb64_8bit, write_ctb32_10bit, write_ctb16_8bit, write_ctb64_stall, wide_mf, budget_10bit
     - s01
     - low data bit of every write beat inverted
   * - wide_mf_68col
     - m32
     - mutant m32 of the mutant table (plus-to-minus)
   * - writers_end_mark_after_ack, writers_random, writers_random_hold
     - s02
     - picture end mark released without waiting for the write responses

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - m32
     - mutant m32 of the mutant table (plus-to-minus)
     - nv_sao.sv
     - 27, 1
   * - m36
     - mutant m36 of the mutant table (plus-to-minus)
     - nv_sao_region.sv
     - 26, 13
   * - s01
     - low data bit of every write beat inverted
     - nv_sao_wr_arb.sv
     - 13, 10
   * - s02
     - picture end mark released without waiting for the write responses
     - nv_sao_write.sv
     - 3, 3
   * - s04
     - SAO takes neighbours across a tile edge whatever loop_filter_across_tiles says
     - nv_sao_region.sv
     - 27, 2

nv_resid
~~~~~~~~

m31 (bin requests valid whenever reset is released) fails every test through the arithmetic decoder's own
assertion and the replay of the model's bins. r01, run over the whole suite, fails all 23 tests through the
testbench's record comparison. r02 (a level prefix past its limit raising no event), run over the whole
suite, fails prefix_error, and handoff, which fails unchanged.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - basic, sdh, mixed, big_levels, high_levels, pcm, range_error, range_error_negative, range_error_tail, prefix_error, reset, random_state, clip_intra8_64x64, clip_intra10_72x40, clip_p8_200x120, clip_b8_hier_200x120, clip_b10_sao_tmvp, clip_b8_wpp_ctu16, clip_writer_tiles_uniform, clip_writer_pcm_bypass, clip_writer_slices_dependent, clip_b8_amp_bp
     - m31
     - mutant m31 of the mutant table (and-to-or)
   * - handoff
     - (fails unchanged)
     - listed in dv/known_issues, so no fault can be shown

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - m31
     - mutant m31 of the mutant table (and-to-or)
     - nv_resid.sv
     - 23, 23
   * - r01
     - low bit of every TU record inverted
     - nv_resid.sv
     - 23, 23
   * - r02
     - a level prefix past its limit raises no error event
     - nv_resid_step_level.sv
     - 23, 2

nv_ctl
~~~~~~

Run over the whole suite, t02 (interrupt output tied low) fails irq and limit_full, and t03 (the CTU watchdog
counting while the front end is held) fails watchdog_held alone.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - regs, first_access, queue, completion, errors, irq, watchdog_held, job_limit, conceal, perf, reset, random_state, traffic, meet, limit_queued, limit_back, limit_full
     - t01
     - low bit of every register read inverted

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - t01
     - low bit of every register read inverted
     - nv_ctl_regs.sv
     - 17, 17
   * - t02
     - interrupt output tied low
     - nv_ctl_regs.sv
     - 17, 2
   * - t03
     - CTU watchdog counts while the front end is held
     - nv_ctl_sup.sv
     - 17, 1

nv_dbf
~~~~~~

m04 and m24 fail every test between them, and d01 (the low bit of each output record inverted), run over the
whole suite, fails all 14. d02 (no tile edge seen to the right of a CTB), run over the whole suite, fails the
three tile tests tiles_across_off, tiles_across_on and tiles_explicit.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - qp_delta_10bit, b8_hier, b8_slices, pcm_bypass, ctb16, tiles_across_off, tiles_across_on
     - m04
     - mutant m04 of the mutant table (and-to-or)
   * - intra10_ctb64, intra8_ctb64_stall, b8_offsets, p10_ctb32, concealed_ctus, tiles_explicit, three_pictures
     - m24
     - mutant m24 of the mutant table (zero-to-one)

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - m04
     - mutant m04 of the mutant table (and-to-or)
     - nv_dbf_collect.sv
     - 14, 7
   * - m24
     - mutant m24 of the mutant table (zero-to-one)
     - nv_dbf_out.sv
     - 7, 7
   * - d01
     - low bit of every output record inverted
     - nv_dbf_out.sv
     - 14, 14
   * - d02
     - the deblocking filter never sees a tile edge to its right
     - nv_dbf_collect.sv
     - 14, 3

nv_bsdma
~~~~~~~~

m10 fails every test but rate, which m38 fails. Run over the whole suite, b03 (a kill of a job being fetched
ignored) fails kill alone. b02 (a kill in the cycle that the job leaves the queue ignored) passes every test, so
the suite does not check a kill that arrives in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - basic, random, large_nal, epb_split, desc_error, desc_limit, data_error, kill, reset, random_state
     - m10
     - mutant m10 of the mutant table (eq-to-ne)
   * - rate
     - m38
     - mutant m38 of the mutant table (and-to-or)

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - m10
     - mutant m10 of the mutant table (eq-to-ne)
     - nv_bsdma.sv
     - 11, 10
   * - m38
     - mutant m38 of the mutant table (and-to-or)
     - nv_bsdma.sv
     - 1, 1
   * - b01
     - low bit of every lookahead record inverted
     - nv_bsdma_la.sv
     - 11, 11
   * - b02
     - a kill of the job at the head of the queue ignored
     - nv_bsdma.sv
     - 11, 0
   * - b03
     - a kill of a job being fetched ignored
     - nv_bsdma_fetch.sv
     - 11, 1

nv_axi
~~~~~~

ram_model and ram_macros test the RAM wrappers that the unit's testbench builds beside nv_axi, and a04 is a
fault of the single-port RAM model.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - basic, heavy_backpressure, errors, bounds, reset, random_state, macros_errors, ref_edges
     - a01
     - read data inverted on its way to the ports
   * - ram_model, ram_macros
     - a04
     - single-port RAM model reads with the low bit inverted

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - a01
     - read data inverted on its way to the ports
     - nv_axi_rd.sv
     - 10, 8
   * - a02
     - write strobes kept outside the job's windows
     - nv_axi_wr.sv
     - 10, 8
   * - a03
     - read error flag never passed to the port
     - nv_axi_rd.sv
     - 10, 3
   * - a04
     - single-port RAM model reads with the low bit inverted
     - nv_ram_1p.sv
     - 2, 2

nv_cabac
~~~~~~~~

m41 fails every test through the assertion in nv_cabac that compares the single-step renormalization with the
iterative one, which lies outside synthesis. k01, run over the whole suite, fails all 9 tests through the
testbench's own comparison of the bin values. k02 (an initial offset of 510 or 511 no longer an error) fails
errors alone.

.. list-table::
   :header-rows: 1
   :widths: 62 8 30

   * - Tests
     - Fault
     - Change
   * - basic, mixed, wpp, wpp_one_ctu, init_table, errors, long, reset, random_state
     - m41
     - mutant m41 of the mutant table (not-dropped)

.. list-table::
   :header-rows: 1
   :widths: 8 42 30 20

   * - Fault
     - Change
     - File
     - Tests run, failed
   * - m41
     - mutant m41 of the mutant table (not-dropped)
     - nv_cabac_engine.sv
     - 9, 9
   * - k01
     - low bit of every bin value to nv_ctu inverted
     - nv_cabac.sv
     - 9, 9
   * - k02
     - an initial offset of 510 or 511 no longer an error
     - nv_cabac.sv
     - 9, 1

Status
------

Built: the three bus-functional models, the job-queue driver with output order, cropping, the YUV file and the
ffmpeg and model comparisons, the tests above, the two figures, the damage campaign and the Verilator build.

The testbench was first run against a behavioural stand-in kept outside the repository, with deliberate faults
in it, to see each control test fail on its fault. On the final design ``make test-top`` runs in CI with every
test passing or listed in dv/known_issues, and every error class has its directed test with each record
compared field by field with the model's (class_ctu_bits, first_slice_flag_cleared, first_slice_flag_set and
err_fifo_damage were added last). The parameter-set tests sps_change, sps_change_vui, pps_change_in_picture,
sps_resent, pps_resent and pps_replace were added after that. The covergroups of the cover points and the unit testbenches' part in ``make coverage`` were
added last, and the results are given under Coverage.

Not built
---------

The model gives no completion fields beyond POC, damaged, concealed and PicOutputFlag, so the DPB slot, release
mask, reorder and latency fields are checked only through the output order. FATAL, commit and completion in one
cycle, a pop in the cycle of a push and end-of-sequence NAL units have no test yet. No byte edit raises
CTU_BITS (the largest CTU of the intra QP 22 clips takes about a tenth of the limit), so that class comes from
a writer stream. The model does not write the tiled
reference copy. The nv_sao suite compares the copy with the model's picture tile by tile, and every decode test
at the top level runs with ``+check_ref_reads``, so a reference read of an output buffer fails it. The model
gives neither the source unit nor the detail byte of a record, so the source unit is compared only in the tests
that set ``+record_source``, and the detail only in the nv_hdr tests of BLA and CRA pictures with a current
reference, against the values of the nv_hdr document. No top-level stream has an RPS entry whose held picture has another size or a higher
TemporalId while no concealment reference exists, a decoded picture whose RPS keeps all 16 DPB slots, or a VPS
or hrd_parameters( ) that breaks a sub-layer or CPB order (the nv_hdr test element_ranges has the last).
