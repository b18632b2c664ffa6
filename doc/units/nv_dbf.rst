nv_dbf
------

nv_dbf deblocks each CTB as it arrives and passes the finished area to nv_sao. It joins three streams: lf
(quantization parameters, coding and transform blocks, SAO parameters), motion_edge (prediction-block edges and
motion discontinuities) and recon (the reconstructed CTB). The dbk stream it writes is defined in nv_dbf_pkg.

Working store and the shifted area
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A vertical edge at x modifies three samples on each side and reads four, so the columns right of a CTB's last
8x8 edge are final only after the next CTB's left edge is filtered. The unit therefore finishes, with CTB
(X0, Y0) of size S, the luma area x in [X0-4, X0+S-4) and y in [Y0-4, Y0+S-4), and the chroma area shifted by 2
chroma samples. The last CTB of a picture row extends its area to the right picture edge, and a CTB of the last
row to the bottom edge. Each luma and chroma sample is written out exactly once.

The working store holds the CTB with a border of one 4-sample word above and to the left: 4 rows from the row
buffers and 4 columns from the column buffers. Luma words of 4 samples are spread over 8 one-read one-write banks
so that 4 rows of two adjacent words (a vertical edge segment) and 8 rows of one word (a horizontal one) fall in
8 different banks: bank = (row + 4 x (word mod 2)) mod 8. Chroma words hold 4 Cb and 4 Cr samples in 8 banks
indexed by row mod 4 and word parity. There are two sets of banks, so the next CTB loads while the current one
is filtered and written out.

================== ============================================== ==================================
memory             contents                                       size (large build)
================== ============================================== ==================================
working store      2 sets x (8 x 153 luma words, 8 x 45 chroma)   2 x (49 kbit + 29 kbit)
row buffers        4 luma and 4 chroma rows above the CTB row     4 x 1024 x 40 + 4 x 512 x 80 bit
column buffers     4 luma and 4 chroma columns, by picture row    4 x 544 x 40 + 4 x 272 x 80 bit
above line         QpY, intra, PCM or bypass, cbf of the 8x8      512 x 12 bit
                   blocks on the CTB row's bottom edge
column memory      the same for the right 8x8 column, and the     272 x 30 bit
                   edge parameters of the deferred columns
edge words         the last chroma word of the 4 bottom rows of   4 x 256 x 80 bit
                   a CTB at a tile's right edge, by CTB column
================== ============================================== ==================================

The column buffers are indexed by picture row over the full height. They serve the CTB to the right, which
follows at once inside a tile and a whole tile later at a tile boundary, so the same memory is the tile column
buffer.

The row buffers are indexed by picture column. A CTB leaves the last word of its bottom rows to the next CTB of
the row, whose prefill covers it. When the next CTB column starts another tile, that CTB comes only after the
rest of the current tile, and the CTB below would read a stale or unwritten word. A CTB at a tile's right edge
therefore writes its last chroma word to the edge words and the CTB below reads it from there. Luma needs no
such word, because the last 4 luma columns of a CTB wait for the next CTB's left edge anyway.

Processing of one CTB
~~~~~~~~~~~~~~~~~~~~~

QpY is signed, because it goes down to -QpBdOffsetY in 10-bit streams, and so is the average QP of an edge.
The luma filters compute in 15 bits and the chroma filter in 14, because 9 x (q0 - p0) and the sums of the
strong filter exceed 13 bits at 10 bits per sample. The collector reads the CTB's lf records into maps (QpY, intra and PCM or bypass per 8x8 block, cbf per 4x4
block, transform edges) and its four motion_edge beats. A coding-unit boundary is always a transform edge. The
loader writes the recon beats into the CTB area of the set. The engine then runs five phases:

1. Prefill: the rows above from the row buffers, the columns on the left from the column buffers, and the side
   information of the neighbouring 8x8 blocks (S/4 + 2 cycles).
2. Vertical pass: every vertical edge of the CTB's 8x8 grid, one 4-line luma segment and one chroma segment a
   cycle.
3. Horizontal pass over the working columns from the left neighbour's last 4 columns to the CTB's last
   4 columns. The last group is deferred to the next CTB, which has then filtered the vertical edge it depends
   on: its edge parameters go to the column memory.
4. Write-back of the bottom 4 rows and right 4 columns to the row and column buffers.
5. Write-out of the finished area on the dbk stream.

The boundary strength follows 8.7.2.4 of the standard: 2 when either side is intra, 1 on a transform edge with a
coded luma block on either side, 1 when motion_edge flags a motion discontinuity, else 0. A CTB edge is filtered
only when ctu_info_t.filter_left or filter_top allows it (picture, slice and tile boundaries) and neither CTB is
concealed. A CTB of a slice with deblocking disabled, or a concealed CTB, filters none of its edges. PCM samples
with pcm_loop_filter_disabled_flag and transquant-bypass samples are left unchanged. The luma filter is a
three-stage pipeline (thresholds and second differences, decisions, filtering) and the chroma filter a two-stage
one.

Pictures
~~~~~~~~

The collector writes the K_PIC beats of a picture into the picture store, which holds the beats of two pictures
(2 x PIC_PARAM_BEATS words of 64 bits), and queues one command for the picture after its last beat. The output
reads the beats back and sends them on the dbk stream when the command reaches it, after the last CTB of the
previous picture, and then frees the slot. The collector therefore takes the next picture's records and starts its
CTBs while the previous picture's last CTBs are still filtered and written out, and a third picture's beats wait
until the output has sent the first picture's. The CTBs of both pictures use the same two sets in turn. Each set
keeps the picture and slice records (``pic_param_t``, ``slice_param_t``) as they stood at its K_CTU, so the engine
and the output read the geometry and deblocking settings of their own CTB; the synthesis keeps only the fields they
read. The dbk stream carries each record in its picture's order.

A concealed CTB is sent on the dbk stream with ``lf_across_slices`` 0, because it belongs to no slice and its
boundaries are closed to SAO as to deblocking (see nv_sao).

Throughput and depths
~~~~~~~~~~~~~~~~~~~~~

For a 64x64 CTB the engine takes about 18 cycles of prefill, 128 of vertical and 136 of horizontal segments,
two pipeline drains and 18 cycles of write-back. Loading (768 beats) and write-out (768 beats) each take one
beat a cycle and overlap the other set's filtering, so a CTB costs about 800 cycles when neither side stalls.

================ ===== ====================================================================================
FIFO             depth reason
================ ===== ====================================================================================
recon            8     the loader takes a beat a cycle once its set is free
lf               16    the collector reads a CTB's records as soon as a set is free
motion_edge      8     six records a CTB
commands         8     picture, picture end and CTU commands in stream order; two sets and two picture
                       slots bound them to 7, so the queue never holds the collector
dbk output       4     room is reserved for reads in flight
================ ===== ====================================================================================

Deadlock freedom
~~~~~~~~~~~~~~~~

The three inputs are consumed in decoding order. A CTB's lf and motion_edge records are collected as soon as
one of the two sets is free, without waiting for its recon records, and a set becomes free when its write-out
ends, which depends on nothing upstream. The front end emits every stream of a CTB before the next CTB, so the
recon records of a collected CTB are always eventually produced, even while the lf FIFO is full. The write-out
waits only for the engine, and the engine only for a collected and loaded set. A picture slot is freed by the
output once it has sent the beats, which wait only for the CTBs ahead of them.

Errors
~~~~~~

No class of the error table (interface specification, section Errors) arises in deblocking, so nv_dbf raises
no error event: o_err_valid is held low and o_err is zero. The CTU watchdog and the job limit belong to nv_ctl.

Status
~~~~~~

Built: the whole unit as described, for CTB sizes 16, 32 and 64 and 8- and 10-bit samples, with several tile
columns and rows, and the picture store that lets two pictures overlap.

``make test-dbf`` feeds one picture of a clip of the project's test cases from the reference model's dumps
(slices, lf, edges and the reconstructed picture, which the testbench has the model write when the test
starts) and compares every
deblocked sample with the model's deblocked picture of the same dump. Every sample must be written exactly once
and the CTUs must leave in stream order. The pictures are picture 2 of writer_qp_delta (10 bits, QpY down to -12
and large steps, which fails with the earlier 13-bit filter arithmetic), intra10_64x64, intra8_200x120 with 60 %
stalls on every stream, b8_hier_200x120, b8_offsets_deblock, b8_slices, p10_72x40, writer_pcm_bypass,
writer_ctb16 (16x16 CTBs), the damaged p8_200x120_truncate2 (an aborted CTU and seven concealed ones),
writer_tiles_explicit and both tile pictures of writer_tiles_uniform (loop filtering across tiles off, and on
with motion edges of bS 1 on the vertical tile boundary). A test fails when its dumps are missing or a CTU of the
edge dump has other than four beats. Test three_pictures
sends picture 1 of intra8_200x120 three times in one run, the copies told apart by their last parameter beat,
and checks every forwarded parameter beat against the one sent and that each picture's first CTU is collected
before the previous picture's end has left (the design before the picture store fails this). Not tested in the
unit: an abort reaching nv_dbf in the middle of a CTU (the testbench drops the aborted CTU's records, so the abort
path runs only at the top level). Every test fails on an error event of nv_dbf.
