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
units of the current CTB that hold inter motion, and it also serves as the z-scan availability of 6.4.2 inside
the CTB, because a unit is marked only once its PU has been derived.

============ ========================================================== =====================================
memory       contents                                                   size (large build)
============ ========================================================== =====================================
CTU store    motion of the current CTB, word (row, column) of 4x4 units 256 x 84 bit
above line   bottom unit row of the last CTB written at each x          1024 x 84 bit
column       right unit column of the last CTB written at each y, over  544 x 84 bit
buffer       the full picture height
corner       the above line's old entry at the CTB's last column        one 84-bit register
prefetch     collocated entries of the CTB and one 16x16 column right   16 x 256 bit
============ ========================================================== =====================================

The column buffer is indexed by picture row, so the left neighbour of a CTB is found there whether it was decoded
just before or a whole tile earlier. The above line is written at the end of each CTB, which would overwrite
the above-left neighbour of the next CTB, so the old entry is kept in the corner register. A neighbour outside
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
collocated picture is missing, nv_mvd reads the collocated picture's entries for the CTB's 16x16 rows, from the
CTB's first column to one column right of it (clipped to the picture), on its mf port. The layout is the one
nv_sao writes: a 16-byte entry per 16x16 block, ``mf_entry_t`` in its low 84 bits, row y16 at
mf_base + y16 x ceil(width/64) x 64, entry x16 at 16 x x16. A row is one burst of up to three beats, split at a
4 KB page. The prefetch of a CTB starts while the end-of-CTB pass of the CTB before it runs, as soon as the CTB's
K_CTU is at the head of the cu stream; no K_SLICE can come between, so the slice and its collocated picture are
those of the CTB before. A bus error of such a prefetch is reported with the address of the CTB it belongs to. A picture still in flight (``ref_pic_t.in_flight`` and its job equal to the watermark's) is read only
once ``wm.mf_rows`` covers the CTB row or the picture's bottom. The CTB's PUs wait for the prefetch. Beats with
a bus error are stored as zero, which reads as intra.

End-of-CTB pass
~~~~~~~~~~~~~~~

At K_CTU_END, once the writer is idle, a pass reads the CTB's units in raster order, one a cycle, with the column buffer at the first column
and the line at the first row. It compares each unit with its left and upper neighbour on the 8x8 grid by the
bS 1 rule of 8.7.2.4 (different reference pictures or number of vectors, or a component difference of 4 or
more quarter samples, with the pairing rules for bi-prediction); a side that is intra gives 0. It writes the
bottom row into the line and the right column into the column buffer, and sends the top-left unit of each 16x16
block inside the picture on the mf stream. A 64x64 CTB takes 256 cycles.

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
o_err_valid, o_err               out   error events
================================ ===== ===========================================================================

Depths and deadlock freedom
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cu FIFO is 4 deep: nv_mvd takes a record whenever its sequence is ready for it and joins no other stream, so
depth only smooths the hand-over. The outputs are register slices, and the unit waits on one output at a time;
framing records wait until all three outputs can take them. The prefetch waits only for memory and the
watermark. The watermark belongs to a picture that is ahead of this one in every stream, so its rows complete
without anything from nv_mvd.

Errors
~~~~~~

A bus error on a collocated read is reported once per prefetch as class BUS with the CTB's slice and CTB
address; the entries read as intra. Syntax values (merge_idx, ref_idx, mvd range) are checked by nv_ctu.

Status
~~~~~~

Built: everything above, for CTB sizes 16, 32 and 64, in both builds. PUs follow each other at 16 cycles and
the collocated prefetch of a CTB overlaps the end-of-CTB pass of the one before, but that pass (256 cycles for a
64x64 CTB) still follows the CTB's last PU. Measured by the ``throughput`` test (``make test-mvd``), in steady
state with the outputs always ready and the collocated reads at 20 to 120 cycles of latency:

================================= ============== =========================================
CTB                               cycles per CTB target (16 a PU and 32 more)
================================= ============== =========================================
128 PUs of 8x4                    2,317          2,080
20 PUs (8 of 16x8, 12 of 16x16)   603            352
================================= ============== =========================================

The test fails and is listed in ``dv/known_issues``. Overlapping the pass with the next CTB's PUs needs a second
CTU store and inter map, and the next CTB's left neighbours from the first store while the pass writes the
column buffer. MV scaling runs in three pipeline stages per scaler and the distance scale factor comes from a
table, so the longest stage is one 16 x 16 multiply. Synthesized alone with the script and constraints of
``make synth`` (syn/nv_vdec.sdc, slow corner, RAMs as macros), nv_mvd meets the 3,125 ps clock by the synthesis
estimate of the layout, with its longest path in the set-up of the per-slice reference table. The whole build
did not synthesize at the time (a RAM of another unit over the macro limit), and layout was not run.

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
              rows are covered) and a bus error on the last row read (one BUS event, the PUs unchanged)
random_state  b_slice from a random initial state of the unit
throughput    six CTBs of 128 8x4 AMVP PUs and six of 20 PUs with temporal prediction on, every PU's vector
              taken from the PU before it or its neighbours, so that the reads of a PU still being written are
              checked; prints the cycles per CTB
============= ===================================================================================================

The assertion p_pu_cycles checks the 16-cycle derivation of every PU in these runs. Not tested yet: concealed
CTBs and aborted slices in a model-driven run (no damaged clip is used), references marked long-term that no
motion-field entry shows, and pictures larger than 200x120.
