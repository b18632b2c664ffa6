nv_sao
------

nv_sao applies sample adaptive offset to the areas that nv_dbf finishes, writes the picture to memory twice (the
output picture and the tiled reference copy), writes the motion field of the mf stream, publishes the watermarks
of the picture it is writing and reports each picture's end after its last write response.

Areas and the window
~~~~~~~~~~~~~~~~~~~~

Edge offset needs the deblocked neighbours of each sample, so nv_sao runs one sample behind the deblocking
areas: with CTB (X0, Y0) of size S it writes the luma area x in [X0-5, X0+S-5), y in [Y0-5, Y0+S-5), and the
chroma area shifted by 3 chroma samples, clipped at 0 and extended to the picture's right and bottom edges as
nv_dbf's areas are. The area's rows are produced from a window of three rows of 72 samples (luma, or chroma as
interleaved Cb and Cr) that slides down as each deblocked row arrives. A row of the window holds the deblocked
row from 4 luma (2 chroma) columns left of the deblocked area, so every output sample finds its 3x3
neighbourhood in the window.

=============== ================================================= =================================
memory          contents                                          size (large build)
=============== ================================================= =================================
row buffers     the last two deblocked rows above the next row    2 x 512 x 80 bit, luma and chroma
                of CTBs
column buffers  4 luma and 2 chroma-pair columns left of the      2176 x 40 + 1088 x 40 bit
                next CTB's area, by picture row
above line      SAO parameters, PCM and bypass blocks, slice and  256 x 205 bit
                tile of each CTB of the row above
column memory   the same for the CTB on the left and the CTB      136 x 410 bit
                above it, by CTB row
edge words      the last window word of the two rows above, kept  2 x 2 x 256 x 80 bit
                by a CTB at a tile's right edge, by CTB column
copy bands      two banks of 8 rows of 6 beats for the reference  96 x 288 bit
                copy
carry store     the held tail of each row of the current areas    128 x 324 bit
                (up to 31 samples and the tail's column)
=============== ================================================= =================================

A CTB stores in the row buffers only the words left of the next CTB's window, because the next CTB of the
row still reads the rows above from the words its window overlaps. The next CTB stores those words from its own
window. When the next CTB column starts another tile (a tile column start of the picture record), that CTB comes
only after the rest of the current tile, and the CTB below would find the word stale or never written. A CTB at
a tile's right edge therefore keeps that last word in the edge words, indexed by its CTB column, and reads it
back from there in the next CTB row. Everything else is indexed by picture position and needs no change for
tiles.

Offsets
~~~~~~~

Eight lanes compute a row segment a cycle, in three pipeline stages. The first selects each lane's sample, its
two neighbours, its CTB's parameters and whether each neighbour may be used, the second picks the band or edge
class and its offset, and the third adds the offset and clips. The engine keeps one entry of its output FIFO free
for each beat in the second and third stages. Each lane takes the SAO parameters of the CTB its sample lies in (one
of four: the current CTB, the one on its left, above and above-left), applies the band offset of the four bands
from sao_band_position, or the edge offset of the CTB's class with the two neighbours of 8.7.3 of the standard,
and clips to the bit depth. A neighbour outside the picture, across a slice boundary that the later slice's
slice_loop_filter_across_slices_enabled_flag closes, or across a tile boundary with
loop_filter_across_tiles_enabled_flag 0 leaves the sample unchanged, as do the 8x8 blocks marked in DBK_MASK
(PCM with the loop filter off, transquant bypass). The offsets of sao_param_t are SaoOffsetVal in the order of
edgeIdx 1 to 4 or of the four bands. They take no shift up to 10 bits.

A concealed CTB counts as a slice of its own with slice_loop_filter_across_slices_enabled_flag 0, as in the
reference model. A sample that precedes it in decoding order is left unchanged when a neighbour lies in it, and
a sample that follows it keeps the rule of its own slice's flag.

Writes
~~~~~~

An area starts 5 luma samples (3 chroma pairs) left of its CTB, so its rows would begin and end inside a
32-byte beat. The align stage between the SAO engine and the writers therefore holds back the samples of each
row that lie past the row's last beat boundary (the tail) and writes them in front of the same row of the next
area, whose row then starts on a beat boundary. A tail is held only when the next CTB in decoding order is the
right neighbour, so never at the last CTB of a picture row or of a tile row, and only when the row reaches into a
later beat. The tails wait in the carry store, indexed by the row's place in the area (luma rows 0 to 71,
chroma rows from 72), with a valid bit and length per entry in registers, so the stage writes the row header in
the cycle it arrives and loads the tail into its 40-sample buffer in the next. The stage then sends the samples
on in beats of 8, each marked with the plane of its row, because in P010 the shift of a sample depends on the
bit depth of that plane.

Each output row is one segment: its start byte address (the plane's base, plus the row times the pitch, plus
the column times 1 or 2 bytes, and twice that for interleaved chroma) and its length. A byte accumulator over two
32-byte beats places the row's samples (8-bit in NV12, or 16-bit with the value in the upper bits in P010) and
emits whole beats with their strobes. The segment's write request covers its beats and is split at a 4 KB
boundary. The motion field is held per CTU until its end (an aborted CTU is dropped) and written one row of
16-byte entries at a time. The mf stream carries only the 16x16 blocks inside the picture, in raster order, so
the entries of a CTB clipped by the right picture edge are read out with the clipped row length.

Every picture, concealed CTUs included, is also written as the tiled reference copy of the picture formats
(planes at ref_luma_base and ref_chroma_base of the picture record, tiles of 8 rows by 32 bytes, samples stored
as in the output). Each output row segment also goes to the copy path, addressed by the tile of its first
beat. The copy path collects the consecutive rows of one area that fall in one tile row (a band) in one bank of
the copy bands, and hands the band to its emitter when the area moves on, when a mark arrives or at the
picture's end. The emitter writes each tile column of the band as one burst, because a tile's rows are
contiguous: a whole tile is one aligned 8-beat burst, and the rows of an area that start or end inside a tile
row give a shorter burst. Bytes outside the picture are never written (their strobes are 0). The two banks
let one band fill while the other is written.

Output and copy share write ID 0. Both writers, and the motion field's, end in the same burst stage
(nv_sao_burst), which holds the request, data and mark FIFOs and the completion counts. A writer offers a write
request only when the last beat of that burst is already in its data FIFO, and a round-robin arbiter passes one request a cycle, sends the bursts' data in the
order of the requests and routes each write response back to its writer in that order. A writer's data never
waits for its own commands after its request is granted, so neither writer can block the other. A watermark
mark follows the last CTB of each CTB row, which holds no tail, and takes effect in each writer once every
write it issued before the mark is acknowledged (the copy path first writes out its open band). The burst stage counts
the requests it has queued and the writes acknowledged, a mark keeps the queued count at its arrival, and the
mark is taken once the acknowledged count is at or past that count. A mark therefore waits behind the second
request of a segment split at 4 KB until that request is queued. An equal compare is not enough: a picture's end mark follows its last
row mark with the same count, and an acknowledge of the next picture's first write can arrive in the cycle the
row mark is taken. The sample watermark is the lower of the
two writers' values: Y0 + S - 6 (the rows that both the luma and the chroma areas have finished). The
motion-field watermark is Y0 + S, or the picture height in the last row. pic_done waits for the output, the
copy and the motion field.

While the next picture's CTBs arrive and the previous picture drains, the watermark record names the oldest
picture in the unit, and the next one after its pic_done. A reader of a reference in flight whose job the
record does not name waits (Northing-VDEC microarchitecture, Control and memory ports).

Throughput and depths
~~~~~~~~~~~~~~~~~~~~~

A 64-sample output row takes a header and 9 lane cycles, so a 64x64 CTB takes about 1,000 cycles of the SAO
engine, below the CTU budget though above the 768 of the architecture's table. Both writers take one command a
cycle, so the copy does not slow the engine. The dbk FIFO holds 8 records, the mf FIFO 8 and the output FIFO of
the engine 16 beats. Two pictures may be in the unit, one still being written while the next one's
parameters arrive.

The write budget is 768 beats for a 10-bit 64x64 CTU, output and copy together. ``make test-sao`` (test
budget_10bit, 256x128 with 64x64 CTBs, 10 bits) measures 768.0. Without the align stage every row segment of
both writes touched one beat more (912 beats). The stage adds one cycle to a row that takes a tail, but the
writes no longer limit the unit: the same test reaches pic_done after 26,007 cycles, against 27,883 without the
stage. Pictures with 16x16 CTBs at 8 bits keep some partial beats, because a 16-sample row does not always
reach the next beat and is then written without holding.

Errors
~~~~~~

nv_sao raises no error event: o_err_valid is held low and o_err is zero. A write response with ``error`` or
``dropped`` set is recorded as BUS by nv_axi, which sees the failing burst. No other class of the error table
(interface specification, section Errors) arises in the unit.

Status
~~~~~~

Built: SAO, NV12 and P010 write-out with the align stage, the tiled reference copy, the motion-field write,
watermarks per CTB row and pic_done, for CTB sizes 16, 32 and 64, with several tile columns and rows.

``make test-sao`` takes one picture of a clip of the project's test cases from the reference model's dumps, which
the testbench has the model write when the test starts: the deblocked picture goes in as nv_dbf would write it,
with the CTB records of the lf dump and the PCM and bypass blocks as the mask, and the model's SAO picture is
expected, in the output and in the reference copy. The pictures cover 8 and 10 bits, 8-bit luma with 10-bit
chroma (writer_bitdepth_mixed), CTB sizes 16, 32 and 64 with partial CTBs at the right and bottom edges
(intra8_200x120, b10_sao_tmvp), dependent slices, PCM and bypass blocks, WPP, concealed CTUs, 60 % stalls, and
the tile pictures of writer_tiles_uniform (loop filtering across tiles off and on) and writer_tiles_explicit.
Three more tests chain nv_dbf into nv_sao from the model's reconstructed picture to its SAO picture. Random
pictures with SAO off check the write-out, the copy, the motion field (up to 68 CTB columns) and the write budget
without a reference, because the written picture must equal the input. Every burst is checked for alignment, 4 KB
and WLAST, every watermark against the bytes of both writes already in memory, pic_done against the last write
response, and no byte of the copy buffer outside the picture may be written. Each copy burst must hold exactly
the rows of one area in one tile row, and no byte of the copy may be written twice. A copy of the design whose
band collector never adds a tile's last row to the band above fails every test of the suite but the three
writer tests, whose commands form no areas and whose bursts are not held to bands. On a picture of more than one
CTB row, the sample watermark must reach S - 6 rows and the motion-field watermark S rows before pic_done (a copy
of the design that marks only the last CTB row fails this). The chained tests send a random motion-field entry for
every 16x16 block and check the written motion field. Every test fails on an error event of nv_dbf or nv_sao,
and when its dumps are missing. An assertion bound into nv_sao from dv/sao/sao_wm_check.sv fails a test in which
either watermark falls while its picture stays in the unit.

The tests writers_end_mark_after_ack, writers_random and writers_random_hold drive the output writer and the copy's writer alone with many pictures of bands and marks, and
hold or delay the write responses (writers_end_mark_after_ack holds the first picture's response until the second
picture's write is complete, then answers both back to back). Every data byte carries its picture's number, so
each pic_done is checked against the responses of its picture's writes, and a write of a picture after its
pic_done fails the test. A copy of the design with the equal compare of marks fails all three by the watchdog.
Several pictures through the whole unit are covered only by the top-level decode tests.
