nv_mvd
------

nv_mvd derives the motion of every prediction unit from the cu stream. It builds the merge and AMVP candidate
lists of 8.5.3.2 of the standard, keeps the motion of the current CTB, of the CTB row above and of the CTB
column on the left, prefetches the collocated motion field of each CTB, and sends three streams: the motion of
each inter PU to nv_inter (mv), the motion-discontinuity flags of the CTB's 8x8 grid to nv_dbf (motion_edge) and
the compressed motion of the CTB to nv_sao for the motion-field write (mf).

Motion storage
~~~~~~~~~~~~~~

Motion is held per 4x4 unit as a ``motion_t`` record (84 bits): the prediction flags, reference indices, the
reference pictures as DPB slot and grey flag, and both vectors. A list that is not used is kept zero, so records
compare whole. Intra, concealed and never-written units have no record. A 256-bit map in registers marks the
units of a CTB that hold inter motion, and it also serves as the z-scan availability of 6.4.2 inside the CTB,
because a unit is marked only once its PU has been derived.

============ ========================================================== =====================================
memory       contents                                                   size (large build)
============ ========================================================== =====================================
CTU store    two banks, one for the CTB whose PUs are derived and one   2 x 256 x 84 bit
             for the CTB in the end-of-CTB pass, word (row, column) of
             4x4 units
inter map    the units of each bank that hold inter motion              2 x 256 bit registers
above line   bottom unit row of the last CTB written at each x          1024 x 84 bit
column       right unit column of the last CTB written at each y, over  544 x 84 bit
buffer       the full picture height
corner       the above line's old entry at the CTB's last column        one 84-bit register
prefetch     two banks of collocated entries, each of a CTB and one     2 x 16 x 256 bit
             16x16 column right of it
============ ========================================================== =====================================

The two store banks and their maps alternate between CTBs. The PUs of a CTB write one bank, and at K_CTU_END
that bank goes to the end-of-CTB pass while the next CTB takes the other. The column buffer is indexed by
picture row, so the left neighbour of a CTB is found there whether it was decoded just before or a whole tile
earlier. The pass writes the above line at the end of each CTB, which would overwrite the above-left neighbour
of the next CTB, so the old entry is kept in the corner register. A neighbour outside
the CTB is read from the line, the column buffer or the corner only when ``ctu_info_t`` says that CTB is
available (same slice and tile) and the position lies inside the picture.

Derivation of a PU
~~~~~~~~~~~~~~~~~~

A PU takes 16 cycles from its start to its result. The first eight read A1, B1, B0, A0 and B2 and the
bottom-right and centre collocated entries, one a cycle from the store, line, column buffer, corner or prefetch
buffer. One cycle then forms, for both lists at once, the merge spatial candidates with the parallel merge level,
the partition exclusions and the pruning of 8.5.3.2.3 (a candidate is compared with a neighbour that is
available before pruning, even if that neighbour was itself pruned), the two AMVP spatial searches of 8.5.3.2.7 and the
temporal vectors of 8.5.3.2.8 (bottom right, then centre, each with the long-term check). Six scalers, three per
list, scale the left, above and temporal vectors in parallel in three pipeline stages. The distance scale factor
comes from a 128-entry table of (16384 + abs(td)/2) / abs(td) built at elaboration, so no divider is used. The merge
list is then formed, combined bi-predictive candidates are added one pair a cycle until the chosen index is
reached, zero candidates follow, and 8x4 and 4x8 PUs lose list 1. A PU of a CU of size 8 with a parallel merge
level above 4 uses the CU's shared list. An AMVP vector is the predictor plus mvd, wrapped to 16 bits.

The main sequence sends the PU on the mv stream in the cycle of its result and hands its motion to the store
writer, and the next inter PU of the cu stream starts in that same cycle, so back-to-back PUs take 16 cycles
each. The writer puts the motion into the store one 4x4 unit a cycle while the next PU is derived. A read of the
next PU that falls inside the rectangle of the PU being written takes the writer's motion instead of the store,
and the store read is not made, because the RAM leaves a read of a word being written undefined. The same
rectangle is added to the inter map that the derivation sees. A PU whose result arrives while the writer is
still busy (the PU before it had more than 16 units) waits for it. Intra CUs write nothing. A concealed CTB sends one PU of zero motion from the concealment slot (or grey), clipped
to the picture, and stores nothing.

Collocated prefetch
~~~~~~~~~~~~~~~~~~~

At each CTB of an inter slice with slice_temporal_mvp_enabled_flag, unless the CTB is concealed or the
collocated picture is missing, the PUs read the collocated picture's entries for the CTB's 16x16 rows, from the
CTB's first column to one column right of it (clipped to the picture). They are read on the mf port in the
layout that nv_sao writes: a 16-byte entry per 16x16 block, ``mf_entry_t`` in its low 84 bits, row y16 at
mf_base + y16 x ceil(width/64) x 64, entry x16 at 16 x x16. A row is one burst of up to three beats, split at a
4 KB page. Beats with a bus error are stored as zero, which reads as intra.

The entries of a CTB are fetched while the CTB before it runs. Once the current CTB's own entries are in, the
entries of the next CTB in raster order (the next column, or the first column of the next CTB row) are fetched
into the other bank of the prefetch buffer, with the current slice's collocated picture. When the next K_CTU
names that CTB, its PUs start at once. Any other K_CTU (a tile boundary, or a K_PIC or K_SLICE in between)
finds no match. The guessed fetch is then dropped if it is still waiting for the watermark, or else allowed to
finish, and the CTB's own entries are fetched before its PUs start.

A picture concealed whole brings a K_PIC and no K_SLICE. The slice parameters held from the picture before it
then name that picture's references, so no fetch, guessed or not, starts in a picture until its first K_SLICE.

A fetch of a collocated picture with ``ref_pic_t.in_flight`` set, a guessed one as any other, is checked against
the watermark with the job of the CTB's own picture, which the fetch keeps from its start. While ``wm.active`` is
set, the fetch waits if ``wm.job`` is the collocated picture's job and ``wm.mf_rows`` does not yet cover the
fetched CTB's rows or the picture's bottom, and also if ``wm.job`` is neither the collocated picture's job nor
the CTB's own. nv_sao names only the oldest picture it holds, so the collocated picture may still be queued
behind a third one. The fetch goes ahead when the watermark is inactive or names the CTB's own picture. The
guess never crosses a picture: the last CTB of a picture guesses nothing, and a guess still waiting when the
next picture's first K_CTU arrives is dropped, as above.

End-of-CTB pass
~~~~~~~~~~~~~~~

At K_CTU_END, once the writer is idle and the pass of the CTB before has finished, the CTB's store bank goes to
the pass, K_CTU_END goes out on the mv stream and the next CTB starts. The pass sends K_CTU on the motion_edge
and mf streams, reads the CTB's units in raster order, one a cycle, with the column buffer at the first column
and the line at the first row, and closes both streams with the four edge beats and K_CTU_END. It compares each
unit with its left and upper neighbour on the 8x8 grid by the bS 1 rule of 8.7.2.4 (different reference
pictures or number of vectors, or a component difference of 4 or more quarter samples, with the pairing rules
for bi-prediction), and a side that is intra gives 0. It writes the bottom row into the line and the right
column into the column buffer, and sends the top-left unit of each 16x16 block inside the picture on the mf
stream. A 64x64 CTB takes 256 cycles of the pass, plus one for each cycle in which a PU read takes a port the
pass needs.

The next CTB's PUs run beside the pass and keep priority on every read port. When the CTB in the pass is the
left neighbour, which is the usual case, its right column is not yet in the column buffer, so a left
neighbour is read from the pass's store bank (through its inter map), and the above-left corner is read from
the line until the pass has taken it into the corner register. A CTB that reads line entries the pass writes
(the CTB in the pass is above it or above right, as in a picture or tile one or two CTBs wide) waits at K_CTU
for the pass to finish, and so does a CTB in the same CTB row that is not the right neighbour. K_PIC and
K_SLICE wait for the pass too, because the pass reads the picture's geometry and the slice's reference table.

Streams
~~~~~~~

========== ===================================================================================================
stream     records, in order
========== ===================================================================================================
mv         every K_PIC, K_SLICE and K_AUX beat of the cu stream unchanged; per CTB K_CTU (``ctu_info_t``), one
           ``mv_pu_t`` per inter PU, K_CTU_END; K_ABORT after K_CTU for an aborted CTB; K_PIC_END
motion     per CTB K_CTU, then EDGE_V_PU, EDGE_V_MV, EDGE_H_PU, EDGE_H_MV, then K_CTU_END; an aborted CTB sends
_edge      K_CTU and K_ABORT only; K_PIC_END
mf         per CTB K_CTU, one ``mf_entry_t`` beat per 16x16 block inside the picture in raster order, K_CTU_END;
           K_CTU and K_ABORT for an aborted CTB; K_PIC_END
========== ===================================================================================================

================================= ================================================================================
field                             meaning
================================= ================================================================================
EDGE_V_PU bit 16c+s               a prediction block's left edge lies on x = 8c at rows 4s..4s+3; set for every
                                  PU and intra CU, column 0 included except at the picture's left edge, and for
                                  no edge of a concealed CTB
EDGE_V_MV bit 16c+s               the motion on the two sides of that segment differs; column 0 is compared with
                                  the left CTB whenever one exists in the picture, and nv_dbf applies
                                  ``filter_left``
EDGE_H_PU, EDGE_H_MV              the same for the top edges, row 0 against the CTB above (none at the picture's
                                  top edge)
``mf_entry_t.poc_diff_lX``        Clip3(-128, 127, POC of the picture - POC of the reference)
``mf_entry_t`` of a block that    all zero (intra)
has no inter motion
``mv_pu_t`` of a concealed CTB    x = y = 0, size clipped to the picture, list 0 only, ``ref_l0`` = conceal slot and
                                  grey flag, zero vector
``mv_pu_t`` unused list           flags, index, slot and vector zero
================================= ================================================================================

Ports
~~~~~

================================ ===== ===========================================================================
port                             dir   use
================================ ===== ===========================================================================
i_cu_valid, o_cu_ready, i_cu     in    cu stream from nv_ctu
o_mf_rd_req_*, i_mf_rd_data_*    out   collocated motion reads (ID 2)
i_wm                             in    watermarks from nv_sao
o_mv_*                           out   mv stream to nv_inter
o_motion_edge_*                  out   motion_edge stream to nv_dbf
o_mf_valid, i_mf_ready, o_mf     out   mf stream to nv_sao
================================ ===== ===========================================================================

Depths and deadlock freedom
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cu FIFO is 4 deep: nv_mvd takes a record whenever its sequence is ready for it and joins no other stream, so
depth only smooths the hand-over. The outputs are register slices. The mv stream runs up to one CTB ahead of the
motion_edge and mf streams, and the pass waits only on those two outputs, never on the mv stream, so a stalled
nv_inter cannot hold back the CTB that nv_dbf and nv_sao need. K_PIC_END and the framing of an aborted CTB wait
until the pass is idle and all three outputs can take them. The prefetch waits only for memory and the
watermark. The picture that nv_sao writes is never behind the CTB's own picture in decoding order. If it is not
the collocated picture, nv_sao finishes it without anything from nv_mvd, and the watermark goes on to the next
picture until it names the collocated picture, whose rows only rise, or the CTB's own picture, when every earlier
picture has been written. The top-level testbench asserts that a fetch of a picture in flight is made only once the
picture is finished or below the watermark that names it (Top-level test plan, Readers' watermark).

Errors
~~~~~~

The entries of a collocated read that fails with a bus error are stored as zero and read as intra, and decoding
goes on. nv_mvd raises no event for it, because nv_axi records each failing burst of the motion-field port once,
and nv_ctl marks the picture damaged for that record. Syntax values (merge_idx, ref_idx, mvd range) are checked by
nv_ctu.

Structure
~~~~~~~~~

============== ================================================================================================
module         contents
============== ================================================================================================
nv_mvd         input FIFO, output register slices, main sequence, PU edge flags, concealment
nv_mvd_refs    picture and slice parameters, the slice's reference table (DPB slot, long-term flag and clipped
               POC distance per index)
nv_mvd_col     collocated fetch and prefetch of the next CTB, prefetch buffer
nv_mvd_pu      derivation of one PU, with nv_mvd_search (spatial and temporal searches) and nv_mvd_scale
nv_mvd_store   CTU store banks and inter maps, PU writer, above line, column buffer, corner, neighbour reads
nv_mvd_pass    end-of-CTB pass with the framing of the motion_edge and mf streams
============== ================================================================================================

Status
~~~~~~

Built: everything above, for CTB sizes 16, 32 and 64, in both builds. The target is 16 cycles a PU and at most
32 more a CTB, with no idle cycle between the PUs of a CTB. Measured by the ``throughput`` test
(``make test-mvd``), in steady state with the outputs always ready and the collocated reads at 20 to 120 cycles
of latency:

=================================== ========== ======== =============================================
measure                             measured   limit    unit
=================================== ========== ======== =============================================
CTB of 128 8x4 PUs                  2,051      2,080    cycles per CTB
CTB of 20 PUs (8 of 16x8, 12 of     336        352      cycles per CTB
16x16)
gap between PUs of one CTB          16         16       cycles
gap before the first PU of a CTB    36         48       cycles after the last PU of the CTB before
=================================== ========== ======== =============================================

A CTB is counted from the latest K_CTU_END of the CTB before on any of the three streams to its own latest
K_CTU_END, so the pass is included. The first CTB of a picture is not counted, because no CTB before it runs
while its entries are fetched. The test's CTBs form one CTB row, so none of them waits for the pass, as a CTB
below or beside a narrow tile would (see End-of-CTB pass). The gap before the first PU of a CTB is its own
16-cycle derivation, the writer finishing the last PU of the CTB before (the pass must wait for it, 16 cycles
after a 16x16 PU) and the framing on the mv stream.

MV scaling runs in three pipeline stages per scaler and the distance scale factor comes from a table, so the
longest stage is one 16 x 16 multiply. Synthesized alone (top nv_mvd) with the script and constraints of
``make synth`` (syn/nv_vdec.sdc, slow corner, RAMs as macros), nv_mvd meets the 3,125 ps clock with 47 ps to
spare by the synthesis estimate of the layout, in 55,740 cells, 9,711 of them registers. The longest path runs
from the store bank select through the pass's stage-1 multiplexer and the bS 1 motion compare into the EDGE_V_MV
flags. Layout was not run.

Tested by ``make test-mvd``. Two testbenches are used. tb_nv_mvd_model (dv/mvd/tb_nv_mvd_model.sv) runs the
reference model on a clip (dv/mvd/model_dump.sh), drives the unit with the model's cu transactions and slice
parameters, serves the collocated reads from the motion fields the model dumped for earlier pictures (random
latency), and compares every mv, motion_edge and mf record with the model's. References are given DPB slots in
order of first use, and a reference is marked long-term where the model's motion field says so, because the
dumps carry no marking. The clip tests (``clip_*``) cover every inter clip of dv/tests/cases: P and B
hierarchies, AMP, CTB sizes 16, 32 and 64, WPP, slices, dependent slices, tiles, long-term references, weighted
prediction, open GOP and CRA starts, in 8 and 10 bits. tb_nv_mvd (dv/mvd/tb_nv_mvd.sv) holds directed cases
whose expected values were worked out by hand from 8.5.3.2 and 8.7.2.4:

============= ===================================================================================================
test          checks
============= ===================================================================================================
p_slice       three CTBs of a P picture: AMVP with an empty list, left and above candidates, scaling between POC
              distances 2 and 6 both ways, the above search taking the left's place, duplicate removal, merge with
              B1 pruned against A1, zero candidates with two reference indices, the Nx2N partIdx 1 exclusion,
              left neighbours through the column buffer, a concealed CTB; all edge beats and all mf entries
b_slice       a B picture with temporal candidates from a prefetched field (random memory latency): temporal merge
              scaled to both lists, the centre after an intra bottom right, combined bi-predictive candidates,
              the 8x4 restriction, AMVP on list 1 taking a neighbour's list 0 and the temporal vector from list 0
              without NoBackwardPredFlag; the first mf entries with their POC distances
ctb32         a 48x64 P picture of 32x32 CTBs: a CTB 16 samples wide in the picture (B0 outside it, units
              outside it absent from the edges and the mf entries), an aborted CTB whose PU still goes out and
              whose motion is not stored, and the same CTB again concealed
col_wm_error  b_slice with the collocated picture in flight under a climbing watermark (no read before the CTB's
              rows are covered) and a bus error on the last row read (the PUs unchanged)
random_state  b_slice from a random initial state of the unit
throughput    six CTBs of 128 8x4 AMVP PUs and six of 20 PUs with temporal prediction on, every PU's vector
              taken from the PU before it or its neighbours (the left CTB's while its pass runs), so that the
              reads of a PU still being written and of a CTB in the pass are checked; all edge beats and mf
              entries; prints and checks the figures of Status
col_prefetch  two CTBs of 20 PUs, with a bus error on the second CTB's collocated rows, which are read while
              the first CTB runs, the PUs unchanged
col_drop      two CTBs of a 128x128 picture whose collocated picture is in flight with a watermark that stops
              at 64 rows, so the prefetch guessed for CTB (0, 1) waits, then a new picture: the guess is dropped,
              and no read is made above the watermark
col_third     two CTBs of a 128x64 picture whose collocated picture is in flight while the watermark names a
              third job, fully written, for 1,500 cycles, then the collocated picture from zero rows: no read
              while the third job is named, none above the watermark after it
col_own       as col_third, with the watermark handed to the CTB's own picture after 1,500 cycles, when the
              reads go ahead
conceal_whole two CTBs with temporal prediction, then a picture of two concealed CTBs with no slice: no
              collocated read in the second picture
param_shadow  tb_nv_param_shadow: the shared parameter shadow of nv_mvd_refs and four other units, against
              reference records, under 4,000 random picture and slice beats in any order, indices past the
              record among them (dropped), with idle cycles between
============= ===================================================================================================

The assertion p_pu_cycles checks the 16-cycle derivation of every PU in these runs. Not tested yet: concealed
CTBs and aborted slices in a model-driven run (no damaged clip is used), references marked long-term that no
motion-field entry shows, and pictures larger than 200x120.
