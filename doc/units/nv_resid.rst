nv_resid
--------

nv_resid parses residual_coding (ITU-T H.265 clause 7.3.8.11) for the transform blocks that nv_ctu hands it,
and reads the samples of PCM coding units. It sits between nv_ctu and nv_itq on the tu stream. Every record of
the stream passes through it in order. A TU header whose ``cbf`` is set is replaced by the same header with
``transform_skip`` and ``num_groups`` filled in, followed by the block's non-zero 4x4 coefficient groups. A PCM
header is followed by the samples of its component. nv_resid fetches its bins from nv_cabac over the bin interface
while nv_ctu waits.

An input queue holds the records from nv_ctu. A header that needs bins and finds the queue empty and the parse idle
starts the parse straight from the input, without entering the queue. The parse takes a coded block from the head
of the queue, issues bin requests, and writes each finished coefficient group to a group store of two banks. The
PCM reader takes a PCM header instead and reads its samples. An ordered record queue carries forwarded records,
finished TU headers and PCM beats. The output stage streams each TU header followed by its groups read back from
the store, into a four-entry output queue that drives the tu stream.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``nv_resid``
     - input queue, parameter capture, busy, bank ownership, record queue, error event
   * - ``nv_resid_parse``
     - the registers of the residual_coding state machine, the updates common to every state, the bin request
       and the end of the block's bins
   * - ``nv_resid_step_head``
     - next state for transform_skip_flag and the last position (prefixes, suffixes, locating the last group)
   * - ``nv_resid_step_flags``
     - next state for coded_sub_block_flag, sig_coeff_flag, the greater-1 and greater-2 flags, the signs, the group
       store and the header record
   * - ``nv_resid_step_level``
     - next state for coeff_abs_level_remaining
   * - ``nv_resid_last``
     - last position, its group and scan position, and the context of the flag below it
   * - ``nv_resid_group``
     - sub-block position, coded_sub_block_flag and sig_coeff_flag contexts, and the significance summaries
   * - ``nv_resid_level``
     - base levels, the level of coeff_abs_level_remaining, the Rice parameter, signed groups with sign hiding
   * - ``nv_resid_pcm``
     - PCM sample reads and TU_PCM beats
   * - ``nv_resid_out``
     - group store (``nv_ram_1r1w``, 128 words of 262 bits) and output queue

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Direction
     - Use
   * - ``i_tu_cmd_valid``, ``o_tu_cmd_ready``, ``i_tu_cmd``
     - in
     - tu stream from nv_ctu
   * - ``i_first_valid``, ``i_first_req``
     - in
     - nv_ctu pushes a header that needs bins in this cycle, and the first request of its block (both default
       to 0 when left open)
   * - ``o_busy``
     - out
     - a header that needs bins has been taken and not all of its bins are decoded; low from the cycle after
       the block's last bin
   * - ``o_held``
     - out
     - the parse waits for room in the record queue
   * - ``o_bin_req``, ``i_bin_rsp``
     - out, in
     - bin interface to nv_cabac, the request from registers
   * - ``o_tu_valid``, ``i_tu_ready``, ``o_tu``
     - out
     - tu stream to nv_itq, from the output queue
   * - ``i_killed``
     - in
     - the job of nv_ctu's picture was killed (defaults to 0 when left open)
   * - ``o_err_valid``, ``o_err``
     - out
     - error event, source ``ERR_SRC_RESID`` (registered)

Every valid and ready output is low while ``i_rst_n`` is low, and the input takes nothing then. The parameters of
the module header are not used.

Records
~~~~~~~

A TU header needs bins when its ``cmd.cbf`` or ``cmd.pcm`` is set. Every other record, including a TU header with
``cbf`` clear, is forwarded unchanged. The payload of K_PIC and K_AUX records is a ``param_beat_t`` in its low
bits, and that of K_CTU a ``ctu_info_t``. ``cmd.log2_size`` is the size of the block of the header's own component,
so a chroma block of 4:2:0 has half the luma size.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Record
     - Contents
   * - TU header, ``cbf`` set
     - ``cmd`` as received, ``transform_skip`` as parsed, ``num_groups`` the number of TU_COEFF beats that follow,
       saturated at 31 because the field has five bits (a 32x32 block can have 64)
   * - TU_COEFF
     - one non-zero 4x4 group, in the reverse scan order of parsing: ``group_x`` and ``group_y`` are the sub-block
       coordinates in the block, ``coeff[4 * y + x]`` is TransCoeffLevel at position (x, y) of the sub-block, and
       ``last`` marks the final group of the block
   * - TU header, ``pcm`` set
     - forwarded unchanged
   * - TU_PCM
     - eight samples of the component in raster order, each the raw pcm_sample value of PcmBitDepth bits,
       right-aligned and not shifted to the sample bit depth; ``last`` marks the final beat of the component

``num_groups`` is exact up to 31 groups. ``last`` is always exact, and consumers must take the end of a block from
it.

nv_resid reads four fields of ``pic_param_t`` out of the K_PIC beats as they pass: ``transform_skip_enabled``,
``sign_data_hiding``, ``pcm_bit_depth_luma`` and ``pcm_bit_depth_chroma`` (PcmBitDepthY and PcmBitDepthC, not
minus 1). The beats are kept whole in ``nv_param_shadow``. It keeps the job, ``addr_rs`` and
``slice_addr_rs`` of the last K_CTU record for its error events.

Parse
~~~~~

The parse follows clause 7.3.8.11 in order and derives every context index of clause 9.3.4.2 from its own
registers.

.. list-table::
   :header-rows: 1
   :widths: 32 20 48

   * - Syntax element
     - Request
     - Context
   * - transform_skip_flag (4x4, not bypass)
     - regular
     - ``CTX_TRANSFORM_SKIP`` + (chroma)
   * - last_sig_coeff_x/y_prefix
     - regular, one per bin
     - offset and shift of 9.3.4.2.3
   * - last_sig_coeff_x/y_suffix
     - bypass, one run of both suffixes (up to 6 bins), in requests of up to 4
     -
   * - coded_sub_block_flag
     - regular
     - right or lower group coded, plus 2 for chroma
   * - sig_coeff_flag
     - regular, one per position
     - 9.3.4.2.5, including the 4x4 table and prevCsbf patterns
   * - coeff_abs_level_greater1_flag
     - regular, up to 8
     - ctxSet and greater1Ctx of 9.3.4.2.6
   * - coeff_abs_level_greater2_flag
     - regular
     - ctxSet of 9.3.4.2.7
   * - coeff_sign_flag
     - bypass, up to 4 per request
     -
   * - coeff_abs_level_remaining
     - unary bypass prefix, 4 per request, then bypass suffix
     - cRiceParam of 9.3.3.11

The scan is derived from ``cmd.intra``, ``cmd.intra_mode`` (IntraPredModeY or IntraPredModeC) and the block size
as in clause 7.4.9.11, and the vertical scan swaps the last position's coordinates. The scan tables of clauses
6.5.3 to 6.5.5 and their inverses are constants computed at elaboration.

Each request comes from the request register. Where the next request depends on the bin just returned (the next
last-prefix bin or the y prefix, the next significance flag or the inferred DC flag, the context of the next
greater-1 flag, the end of a remaining-level prefix), both candidates are formed from registers and the bin only
selects between them. The level of coeff_abs_level_remaining and the Rice parameter update are computed from
registers in the cycle after the level's last bin, while the next level's prefix is already requested. The Rice
parameter is forwarded from that computation to the next level's suffix length.

A prefix of at most three ones takes exactly cRiceParam suffix bits, so its suffix is requested straight away. A
longer prefix costs one cycle to form the suffix length. The first request of a block is formed from the
command in the cycle the parse takes it, the last-position suffix is requested with the last prefix bin, and the
greater-1 flags start with the last significance flag. Locating the last group costs one cycle without a request
per block. Each later sub-block costs one cycle to start and one to store the group, and one more once its last
level is complete. The header of the last group is pushed in the cycle its group is stored, and a block waiting
in the input queue or at the input starts in that same cycle.

A header that nv_ctu pushes into its empty output register slice reaches the input one cycle later. When
``i_first_valid`` is high, the input and the input queue are empty, the parse is idle or pushing its last header
and a bank is free, the parse loads ``i_first_req`` into its request register. In the next cycle it presents that
request while it takes the header, and the step of transform_skip_flag or the first last-x bin runs from the
block's start state, so the block starts and takes its first bin in one cycle. The request from nv_ctu must equal
the one the parse forms from the header, which is asserted. Otherwise the parse takes the header one cycle later
and the first request goes out the cycle after that.

The unit test ``basic`` (``make test-resid``) measures 11,580 bins in 10,348 busy cycles on its random blocks,
and every test prints its worst block. That is not a figure for real streams, which the top-level tests measure.

Sign data hiding follows clause 7.3.8.11. When sign_data_hiding_enabled_flag is set, the block is not
transquant-bypassed and the sub-block's first and last significant scan positions are more than 3 apart, the sign
of the first is not coded and is negative when the sum of the absolute levels is odd. The parity is the XOR of
the levels' low bits.

PCM samples are read with one ``BIN_RAW`` request of PcmBitDepth bits each. A beat of eight starts only while the
record queue has room, so its push never waits. nv_ctu decodes pcm_flag and issues ``BIN_ALIGN`` before it sends
the three PCM headers, and ``BIN_INIT_ENGINE`` after nv_resid drops busy.

Busy
~~~~

``o_busy`` rises at the edge that takes a header that needs bins into the input queue, and stays high while any
such header is queued or has bins left. It is the registered count of such headers and falls at the edge after
the last bin of the last one, so nv_ctu presents its next request one cycle after that, while the parse stores the
last group and pushes its header. Busy is not decided from the parse's next state, because that decision waits
for the returned bin and would reach nv_ctu's parse state in the same cycle. nv_ctu issues no bin request while busy is high or while such a header is still
in its output register, so the two requesters of nv_cabac never overlap. PCM blocks keep busy until the last
sample is read.

Queues and deadlock
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Queue
     - Depth
     - Reason
   * - input
     - 4
     - nv_ctu hands over the luma and both chroma headers of a transform unit back to back before it waits on
       busy, and can push the record behind them
   * - group store
     - 2 x 64
     - one bank holds every group of a 32x32 block, and the second lets the next block parse while the first
       drains
   * - record queue
     - 4
     - decouples the parse from the output stage, so a forwarded record or a finished header does not wait on
       the group stream
   * - output
     - 4
     - registered output, and room for the group read in flight

The unit joins no two streams. The parse waits only for a free bank and for room in the record queue, and both
are released by the output stage, which waits only on ``i_tu_ready``. A bank is taken when its block starts and
given back when its last group has been read. So the parse can always go on as long as nv_itq takes records.
nv_cabac answers every request, returning zeros once a NAL unit has ended, so a parse always finishes.

Errors
~~~~~~

Each block reports at most one error event, with the job, slice address and CTB address of the last K_CTU record
and the RBSP bit position of the bin where the fault was seen. ``nal_offset`` is the data port's, returned by
nv_cabac with the failing answer. After an event, no other is reported until a K_ABORT or K_CTU record leaves the
input queue. nv_ctu aborts the slice on the first event, and the chroma blocks it has already queued behind the
failing block would otherwise report the same truncation again.

No event is raised while ``i_killed`` is high. A kill ends the job's data wherever nv_bsdma's fetch stood, and the
block in work then reads past that end, which is not a bitstream error. nv_ctu holds ``i_killed`` from the kill
until its next picture, and every block nv_resid holds belongs to nv_ctu's picture.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Class
     - Detail
     - Condition
   * - ``ERR_SYNTAX_RANGE``
     - 1
     - the last significant position lies outside the block (the parse then starts from the final group)
   * - ``ERR_SYNTAX_RANGE``
     - 2
     - the prefix of coeff_abs_level_remaining reaches 18 ones, which no level of the 16-bit range has, also
       when the request that brings the 18th one ends with the prefix's 0; the record gives the bit position
       after the 18th one, the level saturates and the parse goes on
   * - ``ERR_SYNTAX_RANGE``
     - 3
     - a TransCoeffLevel outside -32768..32767; the coefficient is clamped, and the record gives the bit
       position after the last bin of the group's first such level
   * - ``ERR_TRUNCATED``
     - 0
     - nv_cabac flagged one of the block's requests, because the NAL unit ended inside it

The range of a level is known only once its sign is, which for a hidden sign is at the group's last level. The
group end raises the error, and each level is compared with the range when it commits, with the sign it will
get, so that the record gives the position where the first failing level ended. A level of 32768 fails only
when positive.

The parse always runs to the end of the block, so the tu stream stays well formed. After an error nv_ctu aborts
the slice, and nv_itq drops the CTU on the K_ABORT record.

Assertions
~~~~~~~~~~

The modules assert that an unacknowledged request is held, that a parse starts only when idle, that every push
into a queue finds room, that at most one source pushes the record queue, that the input queue and the count of
pending headers stay in bounds, that a bank is given back only by its owner, that the output is held while not
taken, that bins come back right-aligned in ``count`` bits, and that the escaped position of a response never
trails its RBSP byte position.

Verification
~~~~~~~~~~~~

The testbench (``dv/resid``) connects nv_resid to nv_cabac and plays nv_ctu. It draws random blocks of every size
and component, with random intra modes (so all three scans), transquant bypass, transform skip and sign data
hiding, and levels from 1 up to the 16-bit limit. A residual encoder written in the testbench from clauses
7.3.8.11, 9.3.3.11 and 9.3.4.2, with the standard's TR and EGk binarization, encodes them through the testbench
CABAC encoder of ``dv/cabac``. Between blocks it encodes and requests other regular bins as nv_ctu would, and PCM
units go through pcm_flag, alignment, raw samples and re-initialization. The expected records come from the
drawn blocks. Every output record is compared in full, with random backpressure on the output.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it covers
   * - ``basic``
     - blocks of all sizes without sign data hiding, forwarded records, no backpressure
   * - ``sdh``
     - the same with sign data hiding
   * - ``mixed``
     - 150 blocks with PCM units, cbf-clear headers, K_ABORT and 40 % backpressure
   * - ``big_levels``
     - levels up to 32767 and -32768, long prefixes and suffixes
   * - ``high_levels``
     - many large levels per group, so the Rice parameter reaches its limit of 4
   * - ``pcm``
     - PCM units of 10-bit luma and 5-bit chroma samples, 60 % backpressure
   * - ``range_error``, ``range_error_negative``
     - a level of 32769 or -32770: clamped coefficient and one error event at the bit position after the
       level's last bin, which the testbench takes from the response that completes the encoder's bin count
       up to that level
   * - ``range_error_tail``
     - a level of 32768 followed by two more levels with coeff_abs_level_remaining in its group: the error
       event names the first level's position, not the group end
   * - ``prefix_error``, ``prefix_error_18``
     - a prefix of many ones (a level of 4,000,000), and one of exactly 18 ones whose last two and the closing 0
       come in one request (a level of 40,000): the error event at the bit position after the 18th one, which
       the testbench takes from the encoder's bin count, after which the stream is no longer followed
   * - ``reset``
     - reset in mid-traffic, then a new slice presented from the first cycle after it
   * - ``killed``
     - ``i_killed`` high and the NAL unit cut inside the luma samples of a PCM unit: the block reads to its end
       and no TRUNCATED event is raised
   * - ``random_state``
     - ``mixed`` from a random initial state of every register of nv_resid
   * - ``handoff``
     - ``basic``, failing when a block whose header the testbench pushes with the bin that ends its own syntax
       is not requested in the next cycle

The clip tests (``clip_*`` in ``make test-resid``, every clip of ``dv/tests/cases`` in ``make test-resid-clips``)
play nv_ctu from the reference model's dumps instead. The input is the tu stream of ``tu.txt`` with each header as
nv_ctu sends it (``transform_skip`` and ``num_groups`` zero) and the K_PIC and scaling beats of ``slices.txt``. The
bin server replays the residual steps of ``bins.txt`` in order: the regular bins of residual contexts, the PCM
reads and the bypass bins that follow them. Each request must match the next step in operation, context index,
bypass count and raw width. Every output record is compared in full with ``tu.txt``, with random input gaps,
output stalls and bin stalls, and no error event may occur.

Status
~~~~~~

Built: the whole residual_coding syntax of Main and Main 10, sign data hiding, transform skip, PCM samples, the
tu stream records and the error reports. All tests listed above pass except ``handoff``, and so do the 72 clips of
``make test-resid-clips``. ``handoff`` measures 2 idle cycles over 30 blocks (worst 2) between the bin that pushes
a header and the block's first request, where none are allowed, and is listed as a known issue. The same test
counts 36 idle cycles at the 31 returns from nv_resid to nv_ctu, one at each return since busy is a register. A block starts
in the cycle after that bin only when the parse is idle or pushing the header of the block before it. After the
last bin of a block, the level commit and the group store still take one or two cycles before the next block can
start, so a header that arrives within them, or waits in the input queue behind the block, starts one or two
cycles late. Removing them needs a second set of parse registers for the end of a block. ``num_groups`` saturates at 31 until ``tu_header_t`` has a
wider field. The range extensions (extended precision, persistent Rice adaptation, RDPCM, cross-component
prediction and CABAC bypass alignment) are not built, because Main and Main 10 have none of them. Line and branch
coverage has not been measured.
