nv_intra
--------

nv_intra reconstructs every coding unit of a CTU into a CTB buffer and hands the finished CTB to nv_dbf. It joins
three streams: pred (coding units and transform blocks from nv_ctu), resid (residual rows from nv_itq) and ipred
(inter prediction samples from nv_inter). Intra blocks are predicted here with all 35 modes of ITU-T H.265
clause 8.4.4.2, with reference substitution, the [1 2 1] filter, strong smoothing of 32x32 luma, the DC and
angular edge filters and constrained intra prediction. Inter blocks take their prediction from the ipred stream,
and PCM blocks take their samples from the resid stream. Every block is written to the CTB buffer as
Clip1(prediction + residual) at eight samples a cycle.

The unit has these parts:

* three input FIFOs, of which the pred and resid ones are RAM FIFOs (``nv_intra_queue``), the record decode
  (``nv_intra``), and the CTU sequencer (``nv_intra_seq``), which holds the picture parameters and walks the CTU's
  records in decoding order;
* two CTB buffers (``nv_intra_ctb_buf``) with their port selection and busy flags (``nv_intra_ctb_pair``), one
  being reconstructed while the other is sent to nv_dbf;
* the decoded and intra maps of the CTB (``nv_intra_map``);
* the copy of inter prediction samples into the buffer (``nv_intra_inter``);
* the neighbour store (``nv_intra_nbr``): the above-row line for the whole picture width, the left column of the
  CTB to the left, the corner samples, and the edge capture that refreshes them while the CTB is written;
* the dispatch (``nv_intra_dispatch``): two slots for the next blocks and two reference builders
  (``nv_intra_ref``) that gather, substitute and filter their references while earlier blocks are reconstructed;
* the forwarding registers (``nv_intra_fwd``): the bottom row and right column of the last 4x4 block written in
  each plane;
* the block datapath (``nv_intra_tu``): the predictor (``nv_intra_pred``, with its arithmetic stage in
  ``nv_intra_blend``), a prediction queue, a queue of two blocks waiting for reconstruction and the
  reconstruction stage;
* the output side (``nv_intra_out``), which streams finished CTBs as the recon stream.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Direction
     - Use
   * - ``i_pred_valid``, ``o_pred_ready``, ``i_pred``
     - in, out
     - pred stream from nv_ctu
   * - ``i_resid_valid``, ``o_resid_ready``, ``i_resid``
     - in, out
     - resid stream from nv_itq
   * - ``i_ipred_valid``, ``o_ipred_ready``, ``i_ipred``
     - in, out
     - ipred stream from nv_inter
   * - ``o_recon_valid``, ``i_recon_ready``, ``o_recon``
     - out, in
     - recon stream to nv_dbf, from a registered FIFO
   * - ``o_err_valid``, ``o_err``
     - out
     - tied low: the unit finds no bitstream error of its own

Every valid and ready output is low while ``i_rst_n`` is low. ``MAX_PIC_WIDTH`` sizes the above line and
``MAX_BIT_DEPTH`` the width of every stored sample, so the small build stores 8-bit samples.

Stream formats
~~~~~~~~~~~~~~

nv_intra reads ``width``, ``height``, ``log2_ctb``, ``bit_depth_luma``, ``bit_depth_chroma``,
``strong_intra_smoothing`` and ``constrained_intra_pred`` out of the K_PIC beats of the pred stream, which
``nv_intra_seq`` keeps whole as ``pic_param_t`` in ``nv_param_shadow``. Where the
record layouts leave a choice, the unit takes them as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Meaning
   * - ``pred_tu_t.x``, ``y``
     - luma position of the block in the CTB, as in ``tu_cmd_t`` (a chroma block is at half of it)
   * - ``pred_tu_t.intra_mode``
     - the final mode of the block's component (IntraPredModeY or IntraPredModeC), 0 to 34
   * - ``pred_tu_t.cbf``
     - must equal ``!zero`` of the paired RESID_TU (asserted); the unit takes a block's ``zero`` from it, so that
       the block can start before its RESID_TU reaches the head of the resid stream
   * - RESID_ROW of a 4x4 block
     - rows 2i and 2i + 1 in one beat, the even row in the low half
   * - ``ipred_pu_t.x``, ``y``, ``w``, ``h``
     - luma position and size of the PU in the CTB; a PU may extend past the picture edge (concealment)
   * - IPRED_SAMPLE, luma
     - one row of the PU, samples x to x + 7 in bits ``[10 i +: 10]``; a PU 4 wide fills the low four, and the
       last beat of a 12-wide AMP row carries four samples (only those are written)
   * - IPRED_SAMPLE, chroma
     - one chroma row, four Cb and four Cr interleaved as in NV12 (Cb in the even samples, Cr in the odd ones); a
       PU 4 wide fills the first two pairs
   * - recon K_DATA
     - luma rows of the CTB, eight samples a beat, then chroma rows as four Cb and four Cr interleaved as in NV12;
       samples outside the picture are zero
   * - recon K_CTU
     - the ``ctu_info_t`` of the pred stream's K_CTU

The ipred beats of a PU are its h luma rows of ceil(w / 8) beats, then its h / 2 chroma rows of ceil(w / 8)
beats. The PU with ``last_in_cu`` ends the inter CU's prediction.

CTU sequence
~~~~~~~~~~~~

At the pred stream's K_CTU the sequencer waits for K_CTU on resid and ipred and for a free CTB buffer, clears the
decoded and intra maps, and loads the corners. Then it takes the CU records:

* An intra PRED_CU marks its area as intra in the map.
* A PCM PRED_CU waits until both dispatch slots are empty, because it marks its area as decoded as well as intra.
* An inter or skip PRED_CU waits until the slots are empty and every block is written, then copies the PUs from
  the ipred stream into the buffer at a beat a cycle and marks the CU as decoded and not intra.
* A PRED_TU enters one of two dispatch slots, in decoding order. An intra block starts its reference builder
  from its slot. The oldest block leaves for the datapath when the reconstruction queue has room, the predictor
  issues no beat of an earlier block after this cycle and, for intra, its references are ready. Its first beat
  is issued in that cycle when the predictor is idle, else in the next one. The reconstruction stage takes each
  block's RESID_TU from the resid stream when it starts that block. A 4x4 block that follows another takes it
  in the cycle of the other's last row.
* K_CTU_END, once both slots are empty, every block is written and resid and ipred show K_CTU_END too, waits
  until the edge capture has stored its last words and then hands the buffer to the output side.

An inter block with ``zero`` set needs no work, because the buffer already holds its prediction. An inter block
with residual reads its prediction back from the buffer, adds the residual and writes it again.

The decoded map has one bit per 4x4 luma unit of the CTB. A luma intra block sets its bits when its last row is
written, and chroma blocks read the bits of their co-located luma. Decoding order is z-scan, so a unit is decoded
exactly when MinTbAddrZs of clause 6.4.1 says it is available within the CTU.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - Memory
     - Contents
     - Size (large build)
   * - CTB buffers
     - 2 x 8 ``nv_ram_1r1w`` banks of 768 samples: luma 64x64 at 0, Cb at 512, Cr at 640
     - 2 x 61 kbit
   * - above line
     - ``nv_ram_1r1w``, words of four samples of one plane and two intra flags; luma at x / 4, Cb and Cr
       after it
     - 2048 x 42 bit
   * - left column
     - ``nv_ram_1r1w`` of two halves, each 16 luma and 8 + 8 chroma words of four samples down the column, with
       intra flags; the CTU reads one half and fills the other for the next CTU
     - 64 x 42 bit
   * - edge capture
     - the CTB's bottom row as 32 line words with a ready flag each, and per plane the right-column samples of
       the four rows being gathered and the last word gathered
     - about 1,600 bits
   * - references
     - two builders of 65 + 65 + 32 samples and the DC value, and the 17 references of a 4x4 block as read with
       their availability and pending flags, in registers
     - 2 x 1,846 bits
   * - forwarding registers
     - per plane, the bottom row and right column of the last 4x4 block written and its position
     - 3 x 93 bits
   * - maps
     - decoded and intra bits of the 256 4x4 luma units
     - 512 bits

A CTB buffer sample (x, y) of a plane sits in bank (x + y) mod 8, and a Cr sample in bank (x + y + 4) mod 8, at
word y x 8 + x / 8 (luma) or 512 + y x 4 + x / 8 (chroma). So eight samples along a row, four along a column, or
four Cb and four Cr of one chroma row always fall in different banks. Each buffer has its own read and write
ports. The output side reads only the buffer it was handed, and reconstruction only the free one.

The intra flags give constrained intra prediction the prediction mode of every 4x4 luma unit outside the CTB:
one flag per four luma columns in the line, one per four luma rows in the left column, and one with each corner
sample. Inside the CTB they come from the intra map.

The corner of a CTB is the above line's sample left of its first column. The line at that column holds the row
above only until the CTB to the left writes its own bottom row, so each CTB reads, at its start, the old line
sample above its last column, and the handover keeps it as the saved corner. The next CTB uses the saved corner
when the CTB before it was its left neighbour, and reads the line otherwise. The start skips every read whose
value is not used. A CTU that starts again at the same position after an abort keeps the value read at its first
start, because the aborted attempt may have written its bottom row into the line already.

In a decode the kept value never reaches a picture. After an abort nv_ctu conceals every CTU up to the next
segment, so the CTB to the right of a restarted one is either concealed, and predicts nothing, or starts a new
slice, and then the CTB above the restarted one is in another slice and the corner is unavailable. The keep is
still part of the unit's contract, because a restarted CTU must leave the unit as its first start found it, and
``restart_corner`` checks it with a stream that only the unit testbench makes.

Reference preparation
~~~~~~~~~~~~~~~~~~~~~

A builder reads the references in the scan order of clause 8.4.4.2.2, four samples a cycle: the left column from
the bottom up, the corner, then the top row. Each read goes to the CTB buffer, the left column, the above line or
the corner registers. A sample is available when:

* inside the CTB, its 4x4 luma unit is decoded (and intra, under constrained intra prediction);
* in the left column, ``avail_left`` is set and the row is inside the picture;
* in the above line, ``avail_up`` (``avail_up_right`` past the CTB's right edge) is set and the column is inside
  the picture;
* at the CTB corner, ``avail_up_left`` is set;

and, under constrained intra prediction, its intra flag is set. Below the CTB and right of it inside the CTB row
nothing is available. Availability is resolved per pair of chroma samples, the chroma footprint of a 4x4 luma
unit.

Substitution runs as the reads arrive. Each unavailable sample takes the last available one before it, and at the
end the samples before the first available one take its value, or 1 << (BitDepth - 1) when none was available.
Then, for luma only, the filter of clause 8.4.4.2.3 is applied in one cycle when the mode and size call for it:
the bilinear strong smoothing of a 32x32 block when strong_intra_smoothing_enabled_flag is set and both sides
pass the flatness test, else [1 2 1]. A DC block sums its 2N references in three cycles: groups of eight, the
group sums, and the division. An angular block with a negative angle projects the side references onto the main
one, four a cycle, with invAngle. The four products k * invAngle + 128 are registers, loaded in the cycle of the
last reference segment and stepped by 4 * invAngle, so that no multiply lies before the projection select.

A builder may start when every earlier block of its plane is written by the end of this cycle, or when exactly
one is not and that block and the new one are both 4x4 intra blocks. That block is the pending block, and its
samples come from the forwarding registers. No inter block with a residual may be waiting for reconstruction or
being reconstructed, because it holds the buffer's read port while its prediction is read back. The two builders
take turns at the neighbour store, and one starts only when the other issues no further read. A builder is
restarted once the last beat of its previous block is issued. A restarted builder overwrites no reference before
its third cycle, and by then that beat has been gathered.

A 4x4 block takes another path through the builder. The builder keeps its 17 references as read, each with its
availability and a flag for the samples that lie in the pending block. Segments of the pending block are not
read from the buffer, which may be writing them in the same cycle. Substitution then runs in one step over all
17 references, once the pending block's last row is written. The forwarding registers pass that row on in the
cycle it is written, so the references are ready in the next cycle. The same step projects the side references
of a negative angle. The DC value of a 4x4 block is summed in the predictor's gather stage.

Prediction and reconstruction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The predictor produces a row segment of eight samples a cycle (a row of four for 4x4) in three stages: the tap
positions, the gather of taps from the references, and the arithmetic. Each stage carries its beat's block
parameters and the builder it reads, so the beats of a block follow the last beat of the block before it without
a gap.

* Angular: each sample j picks taps a and a + 1 of the main reference extended by the projected side, with
  ((32 - f) x ref[a] + f x ref[a + 1] + 16) >> 5. For vertical modes a and f come from the row, for horizontal
  modes from each sample's column, so rows are produced in raster order in both cases.
* Planar and DC use the top reference of each sample and the left reference of the row.
* The DC edge filter and the edge filters of modes 26 and 10 apply to luma blocks smaller than 32x32.

Predictions enter an eight-entry queue with credits. The reconstruction stage takes a prediction beat and a
residual beat, adds and clips them to the component's bit depth, and writes the row segment into the CTB buffer.
A block with ``zero`` takes no residual beats, and a PCM block takes the residual beats as samples. A 4x4 block
takes one residual beat for two rows. It takes the beat on the even row and keeps the high half for the odd row,
which leaves the resid stream free for the next RESID_TU during the last row. Inter blocks fill the same queue
from reads of the buffer.

The angular stage multiplies two 10-bit references by 5-bit weights and adds them, and planar adds four such
products and the rounding term, with the edge filters and the clip behind them. The DC sum of a large block takes
two cycles, because in one cycle it missed the clock by 603 ps in an earlier synthesis of the whole build. In a
synthesis of the unit alone, the longest path ran from a read of the CTB buffer through the reconstruction
adder, the forwarded last row of a 4x4 block, the substitution of its 17 references and the projection select
into a builder's registers. In the synthesis of the whole large build with the edge capture (``make synth``,
slow corner, RAMs as macros), nv_intra meets the 3,125 ps clock by the synthesis estimate of the layout with
100 ps to spare, and the worst paths reported end in the projected references of a builder. The edge capture
adds a lane select behind the write data of the buffer and registers its line words before they are written.
The unit was laid out at the small build's sizes only (``make pnr-intra``, Layout document): it routes with no
DRC violation, meets setup with 328 ps and hold with 21 ps to spare at the slow and fast corners, and is proved
equal to its RTL from reset. At the large
build's sizes, with the settings of the other units, global routing stayed far short of tracks around the 448
register-file macros of its buffers and was stopped.

Edge capture and output
~~~~~~~~~~~~~~~~~~~~~~~

The edge capture sees every write into the buffer being reconstructed, from the reconstruction stage and from
the copy of inter prediction samples:

* A write that ends at the last column of its plane gives one sample of the right column. The four rows of a
  left column word are gathered per plane, and the word is written into the half of the left column store that
  the CTU does not read, one word a cycle, luma first.
* A write into the last row of its plane goes into the bottom row registers. A line word is ready when its
  fourth sample is written, because the bottom row of a CTB is written from left to right (blocks in z-scan, the
  PUs of a CU from left to right). Ready words go into the above line one a cycle, the lowest first.

The intra flags of a word are taken from the intra map when the word is stored. Only words of the CTB's own
samples are stored: a CTB narrower than the CTB size stores no left column words, a CTB shorter than it no line
words, and no sample outside the picture is captured. The line can take the bottom row while the CTB is being
decoded, because every block on the CTB's top edge comes before the blocks of its bottom half in z-scan, so no
block reads the line at the CTB's columns after a bottom-row write. The left column store swaps its halves at
the handover.

The CTB is then handed to the output side, which sends K_CTU, the luma rows, the chroma rows and K_CTU_END,
eight samples a cycle, and releases the buffer. It reads no sample outside the picture and sends zeros there.
K_PIC_END goes out after the picture's last CTB.

Aborts
~~~~~~

A K_ABORT at the head of any input while a CTU is in progress stops the CTU. The unit drops the records of every
input up to and including its K_ABORT, drains the prediction queue and waits for the builders to finish. The CTB
buffer is reused for the next CTU, and nothing of the aborted CTU reaches the recon stream or the saved corners.
Its right column words stay in the half of the left column store that no CTU reads. Bottom-row words that it
has already stored in the line are overwritten by the next CTU, which is the concealed CTU at the same position:
one CTB-sized inter CU, which writes the whole bottom row.

Queues and deadlock
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Queue
     - Depth
     - Reason
   * - pred input
     - 64
     - lets nv_ctu parse several CUs ahead of reconstruction, so that nv_mvd and nv_inter start the reference
       reads of later inter CUs while an inter CU waits for its prediction samples
   * - resid input
     - 64
     - holds the residual rows of those later CUs, which nv_itq sends before nv_intra can take them
   * - ipred input
     - 8
     - keeps an inter CU's sample rows streaming at a beat a cycle
   * - dispatch slots
     - 2
     - the next block and the one after it, so that one builder reads while the other waits for its pending block
       or for the datapath
   * - prediction queue
     - 8
     - covers the three-stage predictor and the buffer read; credits keep it from overflowing
   * - reconstruction queue
     - 2
     - the block being reconstructed and the one whose prediction is issued behind it
   * - output command
     - 4
     - CTB hand-overs and picture ends; the sequencer waits for room
   * - recon output
     - 4
     - registered output; credits cover the read latency of the buffer

The pred and resid FIFOs keep their records in ``nv_ram_1r1w`` (94 and 132 bits a word) and read the oldest
ahead into four head registers, which give one record a cycle. A record pushed while the RAM and its read are
empty goes straight to the head registers, so an empty FIFO presents it in the next cycle as a register FIFO
would. The ready output and the RAM read depend only on registers.

nv_intra cannot deadlock with its producers. Every input stream is in decoding order, and nv_intra consumes each
in that order. At any time it waits for exactly one next record: the head of the pred stream, the RESID_TU or
residual row of the block at hand, or the next ipred record of the inter CU at hand. Every record before that one
in decoding order, on every stream, has already been consumed or sits in an input FIFO. A producer that has not
yet sent the awaited record is therefore not held by nv_intra on the same stream (that FIFO has no record of
its own ahead of it), and the producers upstream send what it needs before anything later: nv_ctu pushes a
PRED_TU in the same cycle as its TU header and the cu records of a CU before its PRED_CU, and nv_itq and nv_inter
produce in order from those. A full pred FIFO can hold nv_ctu only with records that come after the awaited one,
which nv_resid, nv_itq, nv_mvd and nv_inter no longer need. Inside the unit the dispatch slots hold at most two
blocks ahead, every queue is drained by a stage that waits only on later stages, and the output side waits only
on ``i_recon_ready``. A builder that waits for its pending block waits for an earlier block, which leaves the
slots and is written without it. A CTU needs a free CTB buffer, which the output side frees by sending the previous CTB, so
that wait ends as long as nv_dbf takes the recon stream.

Errors and assertions
~~~~~~~~~~~~~~~~~~~~~

The unit checks nothing in the bitstream. Its assertions cover the pairing of each PRED_TU with its RESID_TU
(component, position, size and cbf), PUs inside the CTB, one writer and one reader of the current buffer a
cycle, the output side reading only a handed-over buffer, queue bounds and credits, the CTB buffer banks
(through the RAM wrapper, which also refuses a read of a word being written), one user of the neighbour store
at a time, one fetching builder at a time, a pending block that is a 4x4 block of the same plane, the rows of
each forwarded block in order, predictor beats and taps inside their block, pops of the input FIFOs only when
valid, and the hold of the recon output.

Performance
~~~~~~~~~~~

The recon and ipred streams move eight samples a cycle, and within a block prediction and reconstruction run at
eight samples a cycle (four for 4x4). Each intra block adds the reference reads (N + 1 cycles for an NxN block),
one to four cycles of filtering, DC sum or projection (none for a 4x4 block), and the three predictor stages. The
reference work of a block overlaps the blocks before it, and its first beat follows the last beat of the block
before it.

A 4x4 block that depends on the 4x4 block of its plane just before it reads its other references while that
block is reconstructed, and has them complete in the cycle after that block's last row. Its own last row follows
six cycles later (the three predictor stages and four rows), and the chroma blocks of the CU fill the gaps of the
luma chain. In a CTU of 4x4 blocks the neighbour store, which answers one read a cycle, is the limit: 384 blocks
of five reads take 1,920 cycles, and the CTU start and the waits of dependent blocks add the rest.

Blocks overlap only within a CTU. The first block of a CTU starts its references once the CTU before it is
handed over, so every CTU boundary costs the drain of the last edge words (a few cycles), the sequencer's start
(two cycles, and up to six corner reads) and the first block's reference reads, filtering and predictor stages
before its first write (about 40 cycles for a 32x32 block). A block with a residual also spends one cycle taking
its RESID_TU, because the resid stream gives one record a cycle.

Measured with the inputs at a beat a cycle and the output always ready (``make test-intra``):

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Test
     - Cycles per 64x64 CTU
     - Content
   * - ``throughput``
     - 869
     - intra, random CUs of 8x8 to 64x64 and transform blocks of 4x4 to 32x32; three in four luma blocks and
       one in two chroma blocks have a residual
   * - ``throughput_budget``
     - 832
     - intra, 32x32 CUs with every block coded: four 32x32 luma and eight 16x16 chroma blocks
   * - ``throughput_small``
     - 2,128
     - intra, 8x8 CUs of four 4x4 luma blocks with 4x4 chroma blocks

``throughput`` and ``throughput_small`` fail above the stage limit of 2,300 cycles, and both meet it.
``throughput_budget`` fails above the architecture's budget of 768 cycles for a fully coded CTU and is listed in
``dv/known_issues``. Its CTU takes 768 cycles of writes, 12 cycles in which blocks take their RESID_TU and about
50 cycles at the CTU boundary. The resid stream of a fully coded CTU holds 782 beats (768 rows, 12 RESID_TU
records and two framing records), so even a unit that overlapped its CTUs would need 782 cycles for it. In the
4x4 tests a block with a residual takes three resid beats (its RESID_TU and two row beats) in its four cycles,
so a resid stream at a beat a cycle does not limit them. In the top-level decode of ``intra8_64x64`` nv_intra
waits mostly for the resid stream while nv_itq waits for its own input. This was seen with a probe, and no
target measures it. Inter CUs with a residual cost two passes, the ipred copy and the read-add-write of each
coded block.

Verification
~~~~~~~~~~~~

``dv/intra/tb_nv_intra_model.sv`` runs the reference model on a clip (``dv/mvd/model_dump.sh``). It drives the
pred stream from ``pred.txt`` with the K_PIC beats of ``slices.txt`` and the resid stream from ``resid.txt``, and
compares every recon record with the CTBs of ``recon_NNNN.yuv``, the model's pictures before deblocking. The
ipred stream takes its framing and PU geometry from ``mv.txt`` and the samples of each PU, the CTB-sized PU of
a concealed CTU included, from ``ipred.txt``, in the same order. Inputs have 20 % random gaps and the output 20 % random stalls unless a test sets
others. The clip tests (``clip_*``) cover every clip of ``dv/tests/cases``: all intra modes the encoder chose,
4x4 to 32x32 blocks, strong smoothing, constrained intra prediction, PCM, transquant bypass, inter, skip and AMP
CUs, CTB sizes 16 to 64, partial CTBs at the picture edges, 8 and 10 bits. ``dv/intra/tb_nv_intra.sv`` holds the
three throughput tests, which generate random intra CTUs and check the record kinds, the K_CTU records and their
count, not the samples. The samples of forwarded 4x4 blocks are checked by the clips with 4x4 blocks, which reach
the forwarding path with and without constrained intra prediction. The edge capture is checked by every clip
whose CTBs have intra neighbours to the left or above, with CTB sizes 16 to 64, AMP and inter PUs on the right
column and bottom row, and partial CTBs at the right and bottom edges. The abort clips restart a CTU at the same
position only in the first CTB row, where no saved corner is read. ``restart_corner`` reaches a restart that
keeps one.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``clip_*``
     - every recon record of one clip
   * - ``backpressure``, ``backpressure_inter``
     - writer_pcm_bypass and b8_amp with 60 % input gaps and 70 % output stalls
   * - ``reset_mid``
     - intra8_cip with a reset after 2,000 cycles, then the whole clip again from the first cycle after it
   * - ``random_state``
     - b8_cip from a random start state of the unit
   * - ``abort_intra``, ``abort_inter``
     - a copy of intra8_200x120 (b8_scaling_tskip) truncated in its second (third) access unit by
       ``dv/top/damage_clip.py``: K_ABORT on every stream, then concealed CTUs
   * - ``restart_corner``
     - writer_output_flags with an aborted attempt of CTU 43 (POC 2, CTB (3, 2), whose four CUs are inter) put
       in front of it by ``+restart_at``: a CTB-sized inter CU predicted as a ramp, its transform blocks with cbf
       0 and K_ABORT on every stream. The attempt writes its bottom row into the above line, and the restarted
       CTU must keep the corner of CTB (4, 2), whose first block is a 4x4 luma block in mode 12 that reads it. The
       expected records are the clip's, since nothing of the attempt may show. The test fails when the restart
       reads the line again.
   * - ``throughput``, ``throughput_small``, ``throughput_budget``
     - the figures above, against the bounds given there

The directed cases of the earlier testbench for strong smoothing exactly at its flatness limit and for random
neighbour flags were dropped with the unit's own C reference that gave their expected values. The clips reach
strong smoothing and the neighbour flags of slices, tiles and WPP, but not those two corners.

Status
~~~~~~

Built: all 35 intra modes for luma and chroma, reference availability and substitution, the [1 2 1] filter and
strong smoothing, the DC and angular edge filters, constrained intra prediction, the above line in SRAM with
intra flags, the left column and corners, reconstruction of intra, inter, skip, PCM and bypass CUs, the double
CTB buffer, the recon stream, abort handling, and forwarding of 4x4 blocks with the prediction of the next block
overlapped with the reconstruction of the current one, and the capture of the right column and bottom row as
they are written. Every test passes except ``throughput_budget``, which is listed in ``dv/known_issues``. A CTU of
coded 32x32 CUs takes 832 cycles (``throughput_budget``) against the architecture's 768, a random intra CTU 869
(``throughput``) and a CTU of 4x4 blocks 2,128 (``throughput_small``). Not done: the overlap of two CTUs, which
the budget would need besides a resid stream of fewer records. Layout ran at the small build's sizes only.
