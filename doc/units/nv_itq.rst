nv_itq
------

nv_itq turns the coefficient groups of the tu stream into residual blocks on the resid stream. It scales each
coefficient with the flat or scaling-list factor (ITU-T H.265 clause 8.6.2), runs the inverse transform as a
column pass and a row pass of eight coefficients a cycle each with a transpose buffer between them (clause
8.6.4.2), and passes transquant-bypass blocks, transform-skip blocks and PCM samples through the same ordering.
A block without coded coefficients costs one RESID_TU record and no transform cycles.

The unit is four pipelines that overlap on different blocks:

1. the parser, which reads the tu stream, captures the picture parameters, expands the scaling lists and hands
   coefficient groups to the scaler;
2. the scaler (``nv_itq_dequant``), four stages deep, which writes scaled groups into one of four coefficient
   slots;
3. the column pass, which reads a full slot column by column and writes the transpose buffer;
4. the row pass, which reads the transpose buffer row by row and pushes residual rows into the row queue.

An order queue carries every output record except the residual rows in stream order, and the output stage
splices each block's rows in after its RESID_TU record.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Direction
     - Use
   * - ``i_tu_valid``, ``o_tu_ready``, ``i_tu``
     - in, out
     - tu stream from nv_resid, into a two-entry input FIFO
   * - ``o_resid_valid``, ``i_resid_ready``, ``o_resid``
     - out, in
     - resid stream to nv_intra, from a register slice
   * - ``o_err_valid``, ``o_err``
     - out
     - tied low: the unit finds no bitstream error of its own

Every valid and ready output is low while ``i_rst_n`` is low. The build parameters of the header do not change
the logic. Samples and coefficients are handled at the widths of nv_pkg in both builds.

Input records
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Record
     - Action
   * - K_PIC beats
     - kept whole as ``pic_param_t`` in ``nv_param_shadow``, of which the unit reads ``bit_depth_luma``,
       ``bit_depth_chroma``, ``pcm_bit_depth_luma``, ``pcm_bit_depth_chroma`` and ``scaling_list_enabled``
   * - K_AUX, AUX_SCALING
     - beat ``index`` 0 to 124 of the coded scaling lists, expanded into the scaling store
   * - K_SLICE, other K_AUX
     - dropped
   * - K_CTU, K_CTU_END, K_ABORT, K_PIC_END
     - forwarded with the low 128 bits of the payload (the whole ``ctu_info_t`` of K_CTU)
   * - TU_HEADER, ``pcm`` set
     - RESID_TU with ``pcm``, then the TU_PCM beats as rows
   * - TU_HEADER, ``cbf`` clear
     - RESID_TU with ``zero``, no rows
   * - TU_HEADER, ``cbf`` set
     - RESID_TU, then the transformed rows; the block takes a coefficient slot
   * - TU_COEFF
     - one group to the scaler; ``last`` closes the block

``num_groups`` is not used because its five bits cannot count the 64 groups of a 32x32 block, so the end of a
block is taken from ``last``. A framing record or a header that arrives while a block is still open (an abort
inside the residual) closes the block as it stands, and its rows come out before the framing record.
``tu_cmd_t.qp`` is the Qp' of the block's component, QpBdOffset included, as nv_ctu defines it.

Output records
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Record
     - Contents
   * - RESID_TU
     - ``comp``, ``x``, ``y``, ``log2_size`` copied from the header; ``zero`` for a block without rows;
       ``pcm`` for PCM samples
   * - RESID_ROW
     - eight residuals in raster order, residual i in bits ``[16 i +: 16]``; a 4x4 block sends rows 2i and 2i + 1
       in one beat, the even row in the low half
   * - RESID_ROW of PCM
     - the sample shifted left by BitDepth - PcmBitDepth of its component (clause 8.4.4.1), unsigned in 16 bits;
       each TU_PCM beat becomes one beat, so a 4x4 chroma block of an 8x8 PCM CU leaves as two beats
   * - K_CTU and the other framing records
     - as received

The residual beats of a block leave in raster order, 2^(2 log2_size - 3) beats (two for 4x4).
A residual is saturated to 16 bits after the final shift. The standard does not clip there, but a value beyond
the 16-bit range already saturates the reconstruction clip of nv_intra, so the picture is the same.

Scaling
~~~~~~~

A coefficient becomes ``Clip3(-32768, 32767, (c x m x levelScale[qP % 6] << (qP / 6) + round) >> bdShift)`` with
bdShift = BitDepth + log2(nTbS) - 5. The scaler folds the two shifts into one: the product c x (m x levelScale) is
shifted left by 5 and then right, with rounding, by BitDepth + log2(nTbS) - qP / 6, which ranges from 2 to 15 for
the standard's qP range. A qP past that range saturates the shift at 0. qP / 6 and qP % 6 come from compares
against multiples of 6, not from a divider.

The factor m is 16 when scaling lists are off, and for transform skip of a block larger than 4x4. Otherwise it
comes from the scaling store. Bypass blocks skip the multiply and keep TransCoeffLevel. The scaler takes one
group of 16 coefficients a cycle in four stages: store read, m x levelScale, coefficient x scale, and the
rounding shift and clip, which writes four rows of four into the coefficient buffer.

Scaling lists
^^^^^^^^^^^^^

The 1,000 coded bytes arrive as 125 beats of 8 (byte k in beat k / 8, bits ``[8 (k % 8) +: 8]``): the six 4x4
lists, the six 8x8 lists, the six 16x16 lists and the two 32x32 lists (matrixId 0 and 3), each in up-right
diagonal order (clause 6.5.3), then the six 16x16 DC values and the two 32x32 DC values. Each byte is the value
of ScalingList (or of the DC coefficient), 1 to 255, after nv_hdr has resolved prediction and default lists.

The store is an ``nv_ram_1r1w`` of 64 words of 128 bits. A word is a 4x4 quadrant of an 8x8 list in raster order,
so the lists of sizeId 1 to 3 take four words each and a 4x4 list one word. A collector register gathers the
bytes of one list. When its last beat arrives the parser stops taking input for four cycles (one for a 4x4 list)
while the collector's diagonal order is written out as raster quadrants. A group of a 16x16 block reads the
quadrant that holds its 2x2 source entries, and a group of a 32x32 block the word that holds its single source
entry, which is the upsampling of clause 7.4.5. The DC values sit in a register and replace the factor of
position (0, 0). The lists of a picture are complete long before its first coefficient, because the K_PIC beats
come between them and the previous picture's last group.

The 32x32 chroma lists, which exist only for 4:4:4, are not stored. A 32x32 block reads the intra or inter luma
list.

Inverse transform
~~~~~~~~~~~~~~~~~

Both passes use one engine, ``nv_itq_pass``. It takes eight inputs of one column (or row) a cycle, inputs k0 to
k0 + 7 of the N-point vector, and finishes the vector after N / 8 cycles (one cycle for N of 8). A 4x4 block
goes through at the same rate: each beat holds two 4-point vectors, inputs 0 to 3 and 4 to 7, whose products
are placed in matrix columns 0 to 3 and 8 to 11, so the two never mix in the accumulators and come out as
outputs 0 to 3 and 4 to 7. Its 128
multipliers form the products of the eight inputs with the first 16 columns of the transform matrix, whose
entries come from a constant table built at elaboration (the N-point matrix is every (32/N)-th row of the
32-point one). Two accumulators per output keep the sums over even and over odd input rows apart. Because row k
of the matrix is symmetric for even k and antisymmetric for odd k, output n is even + odd and output N - 1 - n is
even - odd, so 16 columns give all 32 outputs. The DST of 4x4 intra luma uses its own table and no mirror.

A 4x4 DCT takes output 3 - n from the mirror of column n of its vector, and the DST adds its two sums without
a mirror. Transform skip and bypass blocks use the identity. Their inputs skip the multipliers as x x 128 and go straight
into the accumulator of their own output.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Block
     - Column pass
     - Row pass
     - Final shift of the row pass
   * - DCT (all others)
     - DCT
     - DCT
     - 20 - BitDepth
   * - DST
     - DST
     - DST
     - 20 - BitDepth
   * - transform skip
     - identity x 128
     - identity x 128
     - 20 - BitDepth
   * - transquant bypass
     - identity x 128
     - identity x 128
     - 7

The column pass rounds and shifts by 7 and clips to 16 bits (the intermediate clip of clause 8.6.4.2). The
identity gives d back unchanged there and d << 7 before the final shift, which is the transform skip of the
standard for 4x4 blocks (tsShift = 7), the only size Main and Main 10 allow. Bypass shifts back by 7 and gives
TransCoeffLevel.

The engine is pipelined in five register stages: input, products, accumulators, results and a drain that
rounds, shifts and clips eight results a cycle. By logic depth each stage fits the 3,125 ps clock at the slow
corner: a product is a 16 x 8 multiply by a table constant (about 1.5 ns with the table select), an accumulator
adds four products and its old value in a carry-save tree and one carry-propagate add (about 2 ns), the result
stage is one 30-bit add, and the drain is one rounding add, a shift of at most 15 and a saturation. The scaler
likewise has one multiply in each of its two multiply stages (m x levelScale, 8 x 7 bits, and the coefficient
times that scale, 16 x 15 bits). Synthesized alone with the script and constraints of ``make synth``
(syn/nv_vdec.sdc, slow corner, RAMs as macros), nv_itq meets the 3,125 ps clock by the synthesis estimate of
the layout, with its longest path in the product stage of the row pass; the synthesis trades any spare time
for area. In the synthesis of the whole large build nv_itq meets the clock with 18 ps to spare, in the product
stages of both passes. A new vector may complete only when the drain of the previous one has ended, so a block
whose vectors are shorter than those of the block before it starts one or two cycles late.

Buffers
^^^^^^^

The coefficient buffer is eight ``nv_ram_1r1w`` banks of 128 words of 64 bits: bank = row mod 8, word = four
coefficients of a row, four slots of 32 words. A group write fills four banks, and a column read takes one word
from each bank and picks the column. A 64-bit map per slot marks the groups written, so unwritten groups read as
zero without clearing the slot. Four slots let the scaler fill a large block while the column pass works through
the smaller blocks before it.

The transpose buffer is eight banks of 512 words of 16 bits, four slots of 32x32. Sample (row, column) sits in
bank (row + column) mod 8 at word row x 4 + column / 8, so eight rows of one column (column pass) and eight
columns of one row (row pass) each touch every bank once. A 4x4 block sits in bank 4 (row mod 2) +
(row + column) mod 4 at word row x 4 instead, so that the column pass writes two columns and the row pass reads
two rows in one cycle. With four slots the column pass runs ahead of the row
pass by up to three blocks, which keeps both busy in a CTU of 32x32 luma and 16x16 chroma blocks.

The row pass reads a beat only with a credit for its output beat in the 16-entry row queue, so the engine never
stalls.

Queues
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Queue
     - Depth
     - Reason
   * - input FIFO
     - 2
     - a registered input that sustains a beat a cycle; the parser never waits on the passes except for a free
       coefficient slot
   * - order queue
     - 8
     - holds framing, RESID_TU and PCM records while a block is in the passes; full, it stops the parser, which
       cannot block the block at its head
   * - row queue
     - 16
     - covers the row pass latency of about 10 cycles at one beat a cycle

The output stage waits only on ``i_resid_ready``. Blocks leave the passes in the order they entered, so the rows
at the head of the row queue always belong to the transformed block at the head of the order queue.

Performance
~~~~~~~~~~~

The passes run at 8 coefficients a cycle for every block size, and the column pass of a block runs while the
row pass of the blocks before it drains, up to three blocks ahead. The limit is the resid stream, which moves
one record a cycle: besides the residual beats it carries a RESID_TU record for every block and the CTU's two
framing records. Measured in steady state with the input at a beat a cycle and the output always ready
(``make test-itq``):

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Test
     - Cycles per 64x64 CTU
     - Content
   * - ``throughput``
     - 782
     - four 32x32 luma and eight 16x16 chroma blocks, fully coded: 768 residual beats, 12 RESID_TU records and
       the two framing records
   * - ``throughput_small``
     - 1,154
     - 256 4x4 luma and 128 4x4 chroma blocks, fully coded: three output beats a block

In both tests the output carries a record in every cycle between the second and the last CTU, so neither
pass nor the handover between blocks adds a cycle. A probe of the testbench saw the column pass read in 93 %
of those cycles of ``throughput`` and the row pass in 98 %, and in the rest both wait for the output. The
architecture's budget of 768 cycles for a fully coded CTU cannot be met while each block's RESID_TU record and
the framing records share the stream with the residual rows. Even without the RESID_TU records, the two framing
records would leave 770 cycles. ``throughput_budget`` runs the stimulus of ``throughput`` against the budget
and is listed in ``dv/known_issues``. ``throughput`` and ``throughput_small`` fail above the stage limit of
2,300 cycles.

Both tests use transquant-bypass blocks, which take the same cycles in the passes as transformed blocks and
give their coefficients back as the residual.

Errors and assertions
~~~~~~~~~~~~~~~~~~~~~

The unit checks nothing in the bitstream, because every value reaching it has been range-checked upstream. Its
assertions cover handshake stability of the output, the input hold assumption, queue bounds and credits, a
group inside its block, PCM ``last`` on the final beat, an empty header when ``cbf`` is clear, a block aligned
to its size, a slot opened only when free, the drain of the engine never overrun, and bit depths within the
build.

Verification
~~~~~~~~~~~~

``dv/itq/tb_nv_itq_model.sv`` runs the reference model on a clip (``dv/mvd/model_dump.sh``), drives the tu
stream from the model's ``tu.txt`` with the K_PIC and scaling-list beats of ``slices.txt``, and compares every
record of the resid stream with ``resid.txt``. Inputs have 20 % random gaps and the output 20 % random stalls
unless a test sets others. The clip tests (``clip_*``) cover every clip of ``dv/tests/cases``: flat, default and
coded scaling lists, transform skip, transquant bypass, PCM, every block size and QP range of the clips, 8 and
10 bits. ``dv/itq/tb_nv_itq.sv`` holds the throughput tests and one directed test whose expected values are
worked out by hand from clauses 8.6.2 and 8.6.4.2.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``clip_*``
     - every record of the resid stream of one clip
   * - ``backpressure``
     - writer_pcm_bypass with 60 % input gaps and 70 % output stalls
   * - ``abort_intra``, ``abort_inter``
     - a copy of intra8_200x120 (b8_scaling_tskip) truncated in its second (third) access unit by
       ``dv/top/damage_clip.py``, so that the stream holds K_ABORT records
   * - ``reset_mid``
     - intra8_scaling with a reset after 2,500 cycles, then the whole clip again from the first cycle after it
   * - ``random_state``
     - writer_scaling_lists from a random start state of the unit
   * - ``throughput``, ``throughput_small``, ``throughput_budget``
     - the figures above, every record checked (the residual of a bypass block is its coefficients)
   * - ``saturation``
     - inter blocks of every size with only a DC level of 32767, -32768 or -20000 at the highest qP, 8 and 10 bits:
       the scaled level saturates, and every residual is 256 or -256 (1024 or -1024)

No test reaches the intermediate clip of the column pass.

Status
~~~~~~

Built: scaling with flat factors and scaling lists expanded from the coded bytes, transform skip, transquant
bypass, the 4x4 DST, the 4- to 32-point inverse DCT in two overlapped passes at 8 coefficients a cycle for every
size, PCM sample alignment, and the output ordering. Every test above passes except ``throughput_budget``, which
is listed in ``dv/known_issues``. A fully coded CTU takes 782 cycles (``throughput``), over the architecture's
768, for the reason given under Performance, and a CTU of 4x4 blocks takes 1,154 (``throughput_small``). Not
done: the 32x32 chroma lists and transform skip above 4x4 (range extensions only). Not run: layout.
