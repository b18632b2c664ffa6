nv_inter
--------

nv_inter forms the inter prediction of every PU on the mv stream and sends it to nv_intra on the ipred stream. It
reads reference samples from the tiled reference copy of each picture (see Picture and motion-field formats)
through a 32 KB reference cache. A PU is cut into prediction blocks of at most 32 luma samples wide and 16
luma rows high, each carrying both lists and its chroma. The lookup finds every tile of a block's filter
footprint in the cache, locks the lines and reads the missing tiles, several blocks ahead of the filters. A luma
filter and a chroma filter then work through the block side by side, list 0 before list 1, each followed by its
own weighting stage that writes a PU buffer. The read-out sends a PU once both planes of all its blocks are
written.

The unit has these parts:

* the sequencer (``nv_inter``), which keeps the picture and slice records and the explicit weights, queues the
  framing records and PU headers for the read-out and cuts each PU into blocks;
* the cache (``nv_inter_cache``): tags, line state, the block table, the lookup and the release of picture
  numbers, with two parts of its own, the caps on young lines (``nv_inter_caps``) and the reads, fills, data RAMs
  and BUS events (``nv_inter_fill``);
* two filter paths, each a filter (``nv_inter_filter``) and a weighting stage (``nv_inter_weight``) with the list 0
  buffer and the PU buffer of its plane;
* the read-out (``nv_inter_out``).

Prediction blocks
~~~~~~~~~~~~~~~~~

The sequencer cuts a PU in raster order into blocks of 32x16 luma samples, the last column and row taking what is
left (a 48x64 PU gives blocks of 32x16 and 16x16, a 12x16 PU one block). A block records its position in the PU,
the absolute position of its top left sample, the picture geometry and format, the weights and, per list, the
reference's picture number, plane bases, pitch, motion vector and in-flight job. Its footprint in a list and plane
is the set of tiles holding the samples the interpolation reads, from xInt - 3 to xInt + w + 3 and yInt - 3 to
yInt + h + 3 for luma, and from xIntC - 1 to xIntC + w/2 + 1 and yIntC - 1 to yIntC + h/2 + 1 for chroma, each
coordinate clamped to the plane as 8.5.3.3.3 clamps it. A vector far outside the picture therefore reads the edge
tiles only. A footprint spans at most 4 tile columns and 4 tile rows of luma and 4 columns and 3 rows of CbCr, so
a bi-predicted block needs at most 56 lines. A grey reference (``ref_entry_t.grey``) has no footprint.

Reference cache
~~~~~~~~~~~~~~~

A line holds one tile, 8 rows of 32 bytes. The 128 lines form 8 sets of 16 ways. The set is chosen by the plane,
bit 0 of the tile row and bit 0 of the tile column, and the tag holds the picture number (``pic_id``), the
remaining bits of the tile column and the tile row, and a valid bit. Each line also has a ready bit (its data is
in the RAM) and a lock count. The data sits in four RAMs of 256 words by 256 bits, one per plane and tile-column
parity, so the filter of a plane reads the two adjacent tiles of a row in one cycle and the two filters never
share a RAM.

=================== =============================================== =====================================
storage             contents                                        size
=================== =============================================== =====================================
data RAMs           tile rows of the lines, whole words             4 x 256 x 256 bit (32 KB), 1R1W
tags and state      picture number, tile x and y, valid, ready,     128 lines in registers
                    lock count, pictures waiting on the fill
block table         16 blocks: geometry, weights, lists, footprints, registers
                    the line of each footprint tile, the lines
                    each job holds
list 0 buffers      list 0 result of a bi-predicted block at        64 x 136 bit (luma), 32 x 136 bit
                    17-bit precision                                (chroma)
PU buffers          weighted samples of up to eight PUs, 128 luma   1024 x 80 bit (luma), 512 x 80 bit
                    rows of 8 beats                                 (chroma)
weights             ``weight_t`` of the slice, index 16 x list +    32 x 62 bit
                    ref_idx
=================== =============================================== =====================================

The lookup takes one block at a time into a free slot of the block table. It computes the four footprints in one
cycle, the byte address of the first tile row of each in the next two, and then visits one tile a cycle, list 0
luma, list 0 chroma, list 1 luma and list 1 chroma. The list and footprint being visited are copied from the
block table when the visit reaches them, so the tag compares do not pass the table's slot select. A tile whose tag matches is a hit, also while its fill is
still in flight, so requests for one tile are merged. A miss takes a way with a zero lock count, an invalid way
first and otherwise the next from a rotating pointer of the set, writes the tag, clears the ready bit and queues
one read. Either way the line's lock count goes up by one and the line is recorded in the block's map and in the
mask of lines its job holds.

Reads
~~~~~

A queued miss is read as one aligned 8-beat burst at ``base + 8 x pitch x ty + 256 x tx`` of its plane. Reads go
to the reference IDs 8 to 15 (``sub_id`` 0 to 7) in turn, skipping an ID that has six reads outstanding, so up
to 48 are in flight and no ID holds a long queue behind one slow read. A read reserves its line before it is
issued, so read data has no ready. Each ID keeps the lines of its reads in order, the memory returns the reads of
one ID in order, and each beat is written as it arrives into row ``beat`` of its line. The line becomes ready
after its last beat.

A miss of a reference with ``ref_pic_t.in_flight`` set is checked against the watermark, and each miss carries
the job of the block that made it for this. While ``i_wm.active`` is set, the miss at the head of the queue waits
in two cases:

* ``i_wm.job`` is the reference's job and a row of the tile is not yet below ``i_wm.sample_rows``. A luma tile of
  tile row ``ty`` needs ``sample_rows >= 8 ty + 8``, and a CbCr tile needs ``sample_rows >= 16 ty + 16`` because
  chroma row ``r`` covers luma rows 2r and 2r + 1.
* ``i_wm.job`` is neither the reference's job nor the block's own job. nv_sao names only the oldest picture it
  holds, and the reference may still be queued behind it.

The miss is read at once when the watermark is inactive or names the block's own picture, and when the reference
is not in flight. It waits needlessly when the reference is complete but a picture decoded between it and the
block's picture is still in nv_sao. The go-ahead on an inactive watermark relies on every earlier picture having
reached nv_sao, which the top-level testbench asserts at each read (Top-level test plan, Readers' watermark).

A read answered with SLVERR or DECERR writes its errored beats as zeros, makes the line ready so the waiting
blocks go on, and clears the tag's valid bit, so the next lookup of the tile misses and reads it again. The
line records which pictures (jobs) looked it up while its fill was in flight, and the error gives one BUS event
for each of them, at the CTB of the block that missed. nv_ctl counts the event against the job, which marks the
picture damaged.

Locking
~~~~~~~

A line is locked by each job that holds it (a job is one list of a block in one plane) from the lookup until the
filter has read the last row of the line that the job uses. The filter works out that row as it goes: it is the
last footprint row in the line's tile row, in the last strip that reads the line's tile column. The filter of a
plane reads a row only once both lines of the row are ready. ``p_unlocked_by_rows`` checks that no line is left
locked when a job ends.

Lines held by blocks other than the oldest unfiltered block (young lines: a lock count above the oldest block's
own holds of the line) are capped by the needs of the blocks ahead. The needs of a block are worked out from its
footprints when it is looked up. Its need in a set is the number of its footprint tiles that map to the set. A
footprint of n tile columns has (n + 1) / 2 columns (rounded down) of the parity of its first column and n / 2 of
the other, and the same holds for rows, so the need is a sum of products over the lists. Its total need is the
number of tiles of all its footprints. A set need is at most 8 and a total need at most 56. While a young block
walks its tiles, the lookup registers every cycle the largest need of the other blocks in the table for each set,
and their largest total need. The block waits before it takes a line that would make the young lines of its set
more than 16 minus that set's largest need, or more than 128 minus the largest total need in all. Blocks only
leave the table during a walk, so a cap one cycle old is never above the true one. The lookup of the oldest block
never waits for the caps. A bi-predicted 8x8 block needs at most 2 lines a set and 16 in all, so the caps are at
least 14 and 112 where only such blocks are ahead, against 8 and 72 for blocks of 32x16 at their worst.

The unit cannot deadlock:

* blocks are looked up, filtered and read out in the order of the mv stream, and no step of a block waits for a
  later block;
* the oldest block finds a free way for every miss. Every young line that it does not hold was taken by a block
  behind it under a cap that left its set need free, and lines are only released in between. In a set it needs
  at most its set need, counting the lines it holds, so the free ways cover its misses
  (``p_oldest_finds_line``);
* a young block that waits for the caps or for a way waits for older blocks to release lines, and they need
  nothing from it: their reads are queued ahead of its own and their fills complete;
* the miss queue drains as long as IDs have credits, which fills return, and the watermark moves on. The picture
  that nv_sao writes is never behind the block's picture in decoding order. If it is another picture than the
  reference, nv_sao finishes it with blocks already filtered, and the watermark goes on to the next picture,
  until it names the reference (whose rows only rise) or the block's own picture, when every earlier picture,
  the reference included, has been written. Misses are queued in lookup order, so a miss of picture C+1 at the
  head of the queue has every miss of picture C issued ahead of it and never holds back a fill that C needs;
* a filter path waits for the lines of the block at its head, which are locked and being filled, and for the
  read-out to free rows of the PU buffers, which needs only nv_intra to take the ipred stream.

``p_young_cap`` and ``p_young_set_cap`` (in ``nv_inter_caps``) check every cycle that the young lines leave the
oldest block's own needs free in all and in every set, and ``p_need_bound`` that no need exceeds 8 and 56. In
``nv_inter_cache``, ``p_victim_free`` checks that a miss never takes a locked line and ``p_unlock_held`` that no
line is unlocked before it is ready. ``nv_inter_fill`` checks that read data always has a fill waiting for it
(``p_fill_expected``), that no ID exceeds its credits (``p_credit_bound``) and that the BUS event queue never
overflows (``p_error_queue``).

Filters and weighting
~~~~~~~~~~~~~~~~~~~~~

Each filter walks its job in strips of 8 output samples (8 luma samples, or 4 Cb and 4 Cr samples interleaved) and
in each strip down the footprint rows, one row a cycle. The luma and chroma filters run side by side on the same
block, so a block costs about its luma filter time. The pipeline has seven stages:

=========== ====================================================================================================
stage       work
=========== ====================================================================================================
0           clamped row and first column, the tiles and lines of the row, readiness, RAM addresses, the byte
            offset of each of 16 samples in the two tiles
1           RAM read; pick 16 samples (P010 words shifted down by 16 - BitDepth of the plane)
2           horizontal products, 8 lanes by 8 taps (4 for chroma)
3           horizontal sums and the shift by BitDepth - 8; the sample itself at an integer position
4           vertical window of 8 rows and vertical products
5           vertical sums and the shifts of 8.5.3.3.3, giving predSamplesLX
6           output register
=========== ====================================================================================================

predSamplesLX are kept in 17 bits: at half-sample positions in both directions a 10-bit reference gives values
up to 33,247, which 16 bits would wrap. A grey reference gives 1 << (BitDepth - 1) at every position. The
weighting stage has three stages (products, sum with rounding and offsets and shift, clip) and applies
8.5.3.3.4.3 to every sample. The default weighting of 8.5.3.3.4.2 is the same formula with unit weights, zero
offsets and a zero denominator. Explicit weighting is used when the slice carries weights and weighted_pred_flag
(P) or weighted_bipred_flag (B) is set, and the offsets of ``weight_t`` are scaled by 1 << (BitDepth - 8). List 0
of a bi-predicted block goes to the list 0 buffer and list 1 combines with it, also when both lists use the same
picture.

A concealed CTU always takes the default weighting, because it is a copy of the concealment reference. Its slice
record is that of the aborted slice, or, in a picture concealed whole, the record left from an earlier picture,
whose weights do not apply.

PU buffers and read-out
~~~~~~~~~~~~~~~~~~~~~~~

The PU buffers form a ring of 128 luma rows of 8 beats (64 rows in the chroma buffer). The sequencer gives each
PU its height in rows, starting where the previous PU ended, so the buffers hold two 64x64 PUs or sixteen 8x8
PUs. A PU's beat of row r and strip i is at row (base + r) mod 128 (CbCr at (base / 2 + r) mod 64). A filter path
starts a block only when its PU ends within 128 rows of the first row not yet given back by the read-out and is at
most seven PUs ahead of the PU being read out, which keeps one finished bit per plane for each of eight PUs. The
read-out sends a PU once both paths have finished its last block and then gives back its rows. Blocks of later
PUs are looked up while earlier PUs are filtered and read out.

============ =================================================================================================
record       content
============ =================================================================================================
K_CTU        forwarded, ``ctu_info_t`` in the payload
IPRED_PU     ``ipred_pu_t`` with the PU's x, y, w, h and last_in_cu
luma beats   h rows of ceil(w/8) beats; beat i of a row holds x = 8i .. 8i + 7, samples past w are undefined
CbCr beats   h/2 rows of ceil(w/8) beats; beat i holds chroma x = 4i .. 4i + 3 as Cb in the even and Cr in
             the odd samples
K_CTU_END,   forwarded in order; K_PIC, K_SLICE and K_AUX records are consumed
K_ABORT,
K_PIC_END
============ =================================================================================================

Picture numbers
~~~~~~~~~~~~~~~

Lines are tagged by the picture number of their reference, so they stay valid from picture to picture. When the
picture-start record carries releases (``pic_param_t.release_valid`` and ``release_id``), the sequencer queues a
release behind the blocks of the previous picture. The lookup takes it in order, compares one released number a
cycle with every tag, clears the valid bit of the lines that match, and reports the number on ``o_release`` in the
next cycle. A line that a block still holds keeps its data and lock, and only new lookups miss it. A number that
nv_hdr hands out again after ``o_release`` therefore never meets an old line. The last beat of the next
picture-start record waits until the queued release has been taken.

Ports
~~~~~

================================== ===== =========================================================================
port                               dir   use
================================== ===== =========================================================================
i_mv_valid, o_mv_ready, i_mv       in    mv stream from nv_mvd
o_ref_rd_req_*, i_ref_rd_data_*    out   reference reads, sub_id 0..7 for IDs 8..15
i_wm                               in    watermarks from nv_sao
o_ipred_valid, i_ipred_ready,      out   ipred stream to nv_intra
o_ipred
o_release                          out   ``pic_release_t``: a picture number whose lines are dropped, one a cycle
o_err_valid, o_err                 out   error events (class BUS)
================================== ===== =========================================================================

Depths
~~~~~~

================ ===== ==========================================================================================
FIFO             depth reason
================ ===== ==========================================================================================
mv input         4     the sequencer takes a record a cycle except while it cuts a PU into blocks
blocks           2     blocks and releases waiting for a slot of the block table
block table      16    blocks looked up ahead of the filters (15 reads in flight on average in perf_bi16)
output queue     16    framing records and PU headers ahead of the read-out
misses           4     reads waiting for the watermark and a credit
fills            6     per ID, one for each credit
weighting jobs   4     per path, jobs started by the filter and not yet weighted
BUS events       4     errored fills waiting to be reported, one event a cycle per picture
================ ===== ==========================================================================================

Status
~~~~~~

Built: the datapath above in both builds. A P010 reference sample is taken from the upper bits by 16 minus the
bit depth of its own plane, so a stream with 8-bit luma and 10-bit chroma reads its 8-bit luma correctly. The clip
test clip_writer_bitdepth_mixed of ``make test-inter`` checks that stream against the model's predictions, and
writer_bitdepth_mixed of ``make test-top-full`` was run alone and matches the model in both pictures (ffmpeg
refuses the stream). The block table and the tags are registers (about 22 Kbit for the
table), where a register file would be smaller.

The unit was synthesized alone for the ASAP7 slow corner at 3,125 ps, with the RAM wrappers left as black boxes
whose pins were given 40 % and 60 % of the period: about 218,000 cells, 46,800 of them registers, and the clock
met with 30 ps to spare by the synthesis estimate of the layout. The latest path runs from a filter's row
counter through the clamp and the readiness check of stage 0 to a data RAM's read enable, so that stage is the
first to split if layout misses. This is an estimate before layout,
not a signed-off timing; the unit has not been placed and routed. That synthesis predates the ring of PU buffer
rows and the caps taken from the needs of the blocks ahead, which have not been synthesized. They add eight
16-way maxima of 4-bit set needs and one of 6-bit total needs, registered every cycle, an 11-bit compare to the
filter start of each path and a 7-bit add before the PU buffer addresses.

At the top level, with nv_sao writing the tiled reference copy, the clips b10_hier_72x40, b10_sao_tmvp,
b8_hier_200x120, p8_200x120 and writer_weighted of ``make test-top-full`` were run alone and match ffmpeg. The
rest of that suite was not run with this unit. With the ring of PU buffer rows and the caps from the blocks'
needs, b8_hier_200x120 and b10_hier_72x40 of that suite were run again and pass.

``make perf-ctu`` gave 2,485.1 cycles per 64x64 CTU over the 24 inter clips (856 CTUs, 167 pictures, every
picture matching) before those two changes, over the 2,300 target, and that is the best figure measured. It
reported a gap of 1,856 cycles from one picture's last sample write to the next picture's first, about 14 % of
the total, and the remaining cycles come to about 2,125 per CTU. Which unit sets the gap was not analysed. After
the changes, ``make perf-ctu`` was started once and the simulator was stopped by the machine running out of
memory after 3 of the 24 clips (157,870 cycles), so it printed no figure. The target is missed after a second
attempt. The unit figures below suggest the per-CTU part drops where blocks are small, while the gap between
pictures is untouched.

``make test-inter`` runs the unit testbench under its memory model (reads returned after 50 to 400 cycles, in
order per ID and out of order between IDs, 20 % backpressure on requests and on the ipred stream). Expected
samples come from the reference model: its ``--predict`` mode for the directed tests and its ``ipred.txt`` dump
for the clips. The figures are the cycles from the first record to the last sample over ten 64x64 CTBs of a
10-bit picture, divided by ten, and the target is at most 2,300 cycles a CTB.

The checker nv_inter_cache_sva, bound into nv_inter_cache by ``make test-inter`` and ``make test-top``, asserts
that a miss never takes a locked line, that every read answers a queued miss, that a line is valid and ready only
after a fill without error, that no lookup hits a line of a released picture number, and that the oldest block
never waits for the caps and finds a free way for every miss. ``make formal`` proves the same properties for 15
cycles on a copy of the unit's package with 2 block slots and 2 ways, with models of the filters and the memory
in place of the rest (test plan, Proofs and deliberate test bugs).

================ ============================================================ ========= =====================
test             case                                                         cycles    tile reads a CTB
                                                                              a CTB
================ ============================================================ ========= =====================
perf_bi16        sixteen 16x16 bi-predicted PUs, one motion for all           1,583     124
perf_bi8         sixty-four 8x8 bi-predicted PUs, fractional motion           2,118     127
perf_pu64        one 64x64 bi-predicted PU                                    1,760     126
perf_random      sixteen 16x16 bi-predicted PUs, random motion of up to 64    2,606     247
                 luma samples per PU
================ ============================================================ ========= =====================

The luma filter of perf_bi8 needs about 2,050 cycles a CTB (64 PUs, two lists of 15 rows and a gap each), so it
must run with almost no wait. With caps of 8 young lines a set, the lookup held about 12 reads in flight and the
filter waited about 420 cycles a CTB for fills. It reached 2,594 with the ring of PU buffer rows alone and 2,118
once the caps follow the needs of the blocks ahead. Widening the block table to 32 slots changed nothing with the
fixed caps, so the table stays at 16.

Keeping the needs per set and refreshing the caps every cycle took perf_pu64 from 2,253 to 1,760 and perf_random
from 2,688 to 2,606, and left perf_bi16 and perf_bi8 unchanged. perf_random is still over the target, and the
miss stands. Its 247 tile reads a CTB are 1,976 read beats, so the data alone fills the bus for 1,976 of the
2,300 cycles. A count taken once with a probe in the testbench, which was not kept, found about 31 reads in flight
on average against the 48 the IDs allow. The lookup waited for the set caps in 72 % of the cycles and never for
the total cap, and the luma filter waited for fills in 42 % of its busy cycles. The bound is the cache's size.
With little reuse a bi-predicted 16x16 block takes up to 8 lines of one luma set, so the 16 ways of a set hold the
oldest block and about one block ahead of it, which is too little look-ahead to cover 50 to 400 cycles of read
latency. The architecture's read budget expects this of random motion.

The watermark tests read a reference in flight. In watermark the reference's own watermark climbs from zero,
and no tile may be read before its rows are below it. wm_third and wm_own keep the watermark on a third job,
fully written, for 3,000 cycles and then hand it to the reference (climbing from zero) or to the reading
picture. A read of the reference while the third job is named fails the test, and a copy of the design that
treats such a reference as complete fails both.
