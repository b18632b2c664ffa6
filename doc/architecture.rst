Northing-VDEC microarchitecture
===============================

The decoder is one clock domain with an entropy front end that turns each job's bitstream into in-order
command streams and a reconstruction back end that turns those streams into pictures. Every unit runs from
its own input streams and processes CTUs in decoding order, so the units overlap by whole CTUs and share no
state except through the streams and the line buffers they own. nv_vdec holds the twelve units and nv_axi and
nothing else.

.. code-block:: text

   AXI4-Lite -> nv_ctl (registers, job queue, error manager, concealment, watchdogs, irq)
                  | fe_job, hdr_job                            ^ errors, progress, pic_info, pic_done
                  v
   nv_bsdma --hring/la--> nv_hdr --slice--> nv_ctu <--bin--> nv_cabac <--dring-- nv_bsdma
                                             |   \--tu_cmd--> nv_resid <--bin--> nv_cabac
                                             |                   | tu
                       cu +------------------+--------+ pred     v
                          v                  | lf     v       nv_itq
                       nv_mvd --mv--> nv_inter --ipred--> nv_intra <--resid--+
                          | motion_edge, mf  |               | recon
                          |                  v               v
                          +-------------> nv_dbf ---dbk---> nv_sao --> picture and motion-field writes
   nv_axi: one AXI4 master, read IDs 0 (bitstream), 1 (control), 2 (motion field), 8-15 (reference)

Shared types live in two packages. nv_pkg holds the build limits, error classes, the job, picture and slice
parameter records, every stream record and the control records between nv_ctl and the units. nv_axi_pkg holds
the AXI types, the IDs and credits, and the requester ports of nv_axi. Every RAM sits behind nv_ram_1p or
nv_ram_1r1w, which the synthesis flow maps to PDK macros above 4,096 bits. The macros have no write mask, so
wide RAMs are written in whole words. A unit that keeps a picture or slice record writes its K_PIC or K_SLICE
beats into nv_param_shadow, which holds whole beats because the last beat runs past the record's top.

Streams
-------

Every connection between units is a valid/ready stream with a registered output and a FIFO at the consumer's
input. The bin interface between nv_cabac and its requesters is the one exception (see below). Records carry a
kind (``rec_kind_e``) and a payload.

========== =================================================================================================
kind       meaning
========== =================================================================================================
K_PIC      one beat of the picture parameters (``pic_param_t``), sent as PIC_PARAM_BEATS beats of 64 bits,
           of which beat i holds bits [64 i +: 64] of the record
K_SLICE    one beat of the slice parameters (``slice_param_t``), SLICE_PARAM_BEATS beats, same rule
K_AUX      an auxiliary beat: an entry point, the weights of one reference index, or 8 bytes of scaling lists
K_CTU      start of a CTU, with ``ctu_info_t`` in the low bits of the payload
K_DATA     payload of the stream
K_CTU_END  end of the CTU
K_ABORT    the CTU in progress is dropped by every unit that receives it
K_PIC_END  end of the picture
========== =================================================================================================

Per-picture and per-slice parameters travel only in these records. No unit reads another unit's registers for
them, so a parameter set rewritten by the front end never changes a picture already in the back end. A unit
forwards the parameter beats its consumers need.

============ ============ ============ =====================================================================
stream       from         to           records
============ ============ ============ =====================================================================
slice        nv_hdr       nv_ctu       K_PIC, AUX_SCALING (125 beats when scaling lists are on), then per
                                       slice segment K_SLICE, AUX_WEIGHT (index 16 x list + ref_idx), AUX_ENTRY
                                       (entry_point_offset_minus1 + 1), and K_PIC_END after the last segment
tu_cmd       nv_ctu       nv_resid     the tu stream's framing and one TU_HEADER per transform block and
                                       component, in decoding order, cbf 0 blocks included
tu           nv_resid     nv_itq       as tu_cmd, each coded TU_HEADER followed by its non-zero 4x4 groups
                                       (TU_COEFF, reverse scan order, ``last`` on the final one), PCM headers by
                                       TU_PCM rows of 8 samples
cu           nv_ctu       nv_mvd       K_PIC, K_SLICE, AUX_WEIGHT, K_CTU, one ``cu_pu_t`` per PU (one for an
                                       intra or PCM CU), K_CTU_END or K_ABORT, K_PIC_END
pred         nv_ctu       nv_intra     K_PIC, K_CTU, per CU one PRED_CU then one PRED_TU per transform block and
                                       component, pairing one to one with the tu stream
lf           nv_ctu       nv_dbf       K_PIC, K_SLICE, K_CTU, LF_SAO, LF_CU per CU (QpY, intra, PCM, bypass),
                                       LF_TU per luma transform block (cbf)
mv           nv_mvd       nv_inter     K_PIC, K_SLICE, AUX_WEIGHT, K_CTU, one ``mv_pu_t`` per inter PU
motion_edge  nv_mvd       nv_dbf       K_CTU, four 128-bit beats of PU-edge and motion-discontinuity flags per
                                       4-sample segment of the vertical and horizontal 8x8 grid, K_CTU_END
mf           nv_mvd       nv_sao       K_CTU, one ``mf_entry_t`` per 16x16 block in raster order, K_CTU_END
resid        nv_itq       nv_intra     K_CTU, per TU one RESID_TU (``zero`` when it has no rows), then its rows
                                       of 8 residuals a beat (rows 2i and 2i + 1 of a 4x4 block in one beat, the
                                       even row in the low half)
ipred        nv_inter     nv_intra     K_CTU, per inter PU one IPRED_PU, its luma rows, then its CbCr rows
recon        nv_intra     nv_dbf       K_CTU, the CTB's luma rows and then its interleaved CbCr rows, 8 samples
                                       a beat, K_CTU_END. An aborted CTU never reaches it
dbk          nv_dbf       nv_sao       deblocked areas with the CTU's SAO parameters and exclusions, in the
                                       layout of the deblocking unit's package
============ ============ ============ =====================================================================

The architecture's slice stream also fed nv_cabac. Here nv_ctu alone receives it and passes the slice QP and
initialization type to nv_cabac with its context-initialization request, because nv_ctu already sequences every
other engine operation (engine initialization, WPP storage, PCM) and a second stream would have to be kept in
step with those requests.

All streams are in decoding order and each unit consumes its inputs in that order. A unit that joins streams
(nv_intra, nv_dbf, nv_sao) therefore always finds the record it needs at the head of one input or still to be
produced upstream, and its own document gives its FIFO depths and the argument.

A concealed CTU is an ordinary CTU with ``ctu_info_t.concealed`` set: one CTB-sized inter CU with zero motion
from the concealment reference (``pic_param_t.conceal_slot``, or mid-grey when ``conceal_grey``), no residual,
no deblocking on its edges, SAO off, and motion stored as intra. The cu_pu_t of that CU is CTB-sized even at the
picture edge, but its ``mv_pu_t`` (and so its inter prediction) covers only the part of the CTB inside the
picture, because a coding unit never crosses the picture edge. A 64x64 CTB with 56 rows inside the picture
therefore gives an ``mv_pu_t`` of w 64 and h 56. The PRED_CU of the CU has DC in every luma mode, as for any inter
CU, its four motion_edge beats are zero and its LF_SAO is zero.

Record details
~~~~~~~~~~~~~~

The units settled these details of the records as they were built.

============================= ===========================================================================
record                        detail
============================= ===========================================================================
slice_param_t.slice_qp        SliceQpY in two's complement (negative at 10 bits)
slice_param_t.nal_offset,     the segment's NAL unit offset in the job and the first bit of its
addr_bit                      slice_segment_address, for nv_ctu's SLICE_ORDER record after a lost segment
slice_param_t.follows_refused nv_hdr refused a segment of the picture after the one it sent before this one,
                              so concealed CTUs ahead of this segment are no sign of a lost segment
lf stream                     a CU's LF_TU records come before its LF_CU, because QpY is known only after
                              the CU's first coded transform block
tu_cmd_t.qp                   the component's Qp' (with the bit-depth offset)
tu_header_t.num_groups        saturates at 31, and the coefficient groups end on ``last``
tu_coeff_t.coeff              raster order in the 4x4 group, coeff[4y + x]
TU_PCM beats                  raw PCM samples, which nv_itq shifts to the bit depth before the resid stream
cu_pu_t.inter_dir             0 for merge, skip and intra
coding units without a        no TU_HEADER and no PRED_TU, although their boundary is still a transform edge
transform tree                for deblocking
pred_tu_t                     x and y are luma positions in the CTB, intra_mode the final mode of the
                              block's component
ipred and recon chroma        interleaved Cb, Cr (Cb in even samples). A 4-wide prediction block fills the
                              low 4 luma samples or the first 2 pairs
recon                         samples outside the picture are zero
concealed CTU                 ctu_info_t.slice_addr_rs is all ones, so it matches no slice
bin_rsp_t.value[3:0]          the error class of a failed BIN_INIT_ENGINE, BIN_ALIGN or BIN_FINISH
bin_rsp_t.nal_offset          the data port's NAL unit offset, for the error records of nv_ctu and nv_resid
============================= ===========================================================================

A residual syntax error found by nv_resid reaches nv_ctl as an error event, and nv_ctl aborts the slice with
ctu_abort, as it does for a CTU watchdog expiry.

RBSP ring ports
---------------

nv_bsdma writes each NAL unit's RBSP into one of two rings, alternately. The header port (to nv_hdr) shows the
oldest NAL unit nv_hdr has not finished, and the data port (to nv_cabac) the oldest one handed over and not
finished. A port shows the 32 RBSP bits at its read pointer, MSB first, with the number of valid bits (below 32
only while data is still arriving or at the NAL unit's end), the end flag, the bit position from the first bit
of the NAL unit header, the emulation-prevention bytes removed before the pointer, the NAL unit's byte offset in
the job, its type and temporal id, and its job. An entry with ``job_end`` holds no NAL unit and marks the end of
the job's data. The consumer advances the pointer by 0 to 32 bits and sees the new window in the next cycle.
``handover`` on the header port moves the NAL unit to the data port at the current byte-aligned pointer, and
``done`` gives the NAL unit back. The escaped position used for entry points is bit_pos / 8 + removed.

The look-ahead record gives nv_hdr the first 64 RBSP bits of the job's next VCL NAL unit, and a ``job_end``
record after the last. nv_hdr extracts that segment's address with the current PPS and passes it in
``slice_param_t.end_addr_ts``, which bounds the segment in decode.

Bin interface
-------------

nv_ctu and nv_resid present requests (``bin_req_t``) from registers, and nv_cabac answers (``bin_rsp_t``) in
the same cycle. ``ack`` is high in the cycle a request completes, and the requester then presents its next
request, chosen with the returned bins, at the next edge. A request without ack is held unchanged. At most one
requester is valid in a cycle: nv_resid only between taking a coded block from nv_ctu and its last bin, and
nv_resid's busy flag keeps nv_ctu quiet meanwhile. Busy is the registered count of blocks taken and not finished,
so it falls at the edge after the last bin, and nv_ctu's next request follows one cycle later. The cycle without a
request at each return to nv_ctu keeps nv_resid's decision on its last bin out of nv_ctu's request path, which
would otherwise run from nv_cabac through nv_resid into nv_ctu's parse state in one cycle.

================ ======================================================================================
request          action
================ ======================================================================================
BIN_REGULAR      one bin with context ``ctx`` (offsets CTX_* of nv_pkg, 154 contexts)
BIN_BYPASS       ``count`` (1 to 4) bypass bins in one cycle, the first in value[count-1]
BIN_BYPASS_UNARY up to ``count`` bypass bins, stopping after the first 0, with their number in rsp.count
BIN_TERMINATE    one terminate bin
BIN_ALIGN        skip to the next byte boundary (pcm_alignment_zero_bit, byte_alignment())
BIN_RAW          ``count`` (1 to 16) raw bits, for PCM samples
BIN_INIT_CTX     initialize the contexts for ``slice_qp`` and ``init_type``, over several cycles
BIN_INIT_ENGINE  initialize the arithmetic decoder at the byte-aligned pointer
BIN_SAVE_WPP     copy the contexts to the WPP store (BIN_LOAD_WPP back)
BIN_SAVE_DEP     copy the contexts to the dependent-slice store (BIN_LOAD_DEP back)
BIN_FINISH       check the slice segment's trailing bits and give the NAL unit back
================ ======================================================================================

``rsp.error`` marks a fault of the request (CABAC_OFFSET at initialization, TRUNCATED, RBSP_LEFTOVER, a wrong
alignment bit), with the read position after it. nv_cabac has no error port. The requester raises the event,
because it holds the slice and CTU position that the record needs.

Timing of the bin loop
~~~~~~~~~~~~~~~~~~~~~~

The bin loop is the one path of the design that crosses units both ways in a cycle. It starts at the data port
register of nv_bsdma and the request registers of nv_ctu and nv_resid, passes the request select and the engines
of nv_cabac, and ends at the requesters' parse state and request registers and at the ring's read pointer. Because nv_resid's busy is a register, no path of the loop passes through nv_resid into nv_ctu.

Control and memory ports
------------------------

============== ================ ==========================================================================
signal         between          meaning
============== ================ ==========================================================================
fe_job         nv_ctl, nv_bsdma the next job (``job_start_t``) in commit order, popped when the unit starts it
hdr_job        nv_ctl, nv_hdr   the same records for nv_hdr
bounds         nv_ctl, nv_axi   the buffer windows of a job slot, loaded at dispatch
err_lost       nv_axi, nv_ctl   error events that found nv_axi's event queue full, with their jobs, counted as
                                dropped records and in their jobs' error counts
err_busy       nv_axi, nv_ctl   job slots with an error event raised or queued in nv_axi
pic_info       nv_hdr, nv_ctl   POC, DPB slot, output flags, status and reference damage for the completion
                                record, at a picture's start and again at its end
poc            nv_hdr, nv_ctl   the picture's POC once its first slice segment header has derived it
progress       nv_ctu, nv_ctl   one per CTU issued, decoded or concealed, and one at the picture's end
held           nv_ctu, nv_ctl   the front end waits on a full output stream, and the CTU watchdog stops
conceal_query  nv_ctu, nv_ctl   before each segment's first CTU and at the picture's end: how many CTUs to
                                conceal first, or skip the segment (SLICE_ORDER)
ctu_abort      nv_ctl, nv_ctu   the CTU watchdog expired, so the slice is aborted
kill           nv_ctl, units    the job limit expired while the job is in the front end
pic_done       nv_sao, nv_ctl   the picture's last write response
job_done       nv_ctl, nv_hdr   the job completed, and its DPB entry is no longer in flight
wm             nv_sao, readers  watermarks of the picture being written
============== ================ ==========================================================================

A job in flight is identified by its queue slot. The wm record names one picture, the oldest in nv_sao. A read
of a reference (``ref_pic_t``) with ``in_flight`` set is decided with the job of the picture it is for (the
reading picture) and, while ``wm.active`` is set, waits in two cases:

* ``wm.job`` is the reference's job and the rows read are not all below ``wm.sample_rows`` (``wm.mf_rows`` for
  motion fields).
* ``wm.job`` is neither the reference's job nor the reading picture's job, because the reference may still be
  queued behind the picture named.

The read goes ahead when ``wm.active`` is clear or ``wm.job`` is the reading picture's job, and a reference
without ``in_flight`` is complete and read at once. This cannot deadlock. The picture in nv_sao is never behind
the reading picture in decoding order, so a picture named other than the reference finishes in nv_sao without
anything from the reader, and ``wm`` moves on until it names the reference, whose rows only rise, or the reading
picture, when every earlier picture has been written. A reader must therefore never let a read of a later
picture hold back one of an earlier picture. The cost is a needless wait when the reference is complete and a
picture between it and the reading picture is still in nv_sao. A clear ``wm.active``, or a ``wm.job`` that is the reading picture's, is taken to mean that every earlier
picture has been written. Pictures enter nv_sao in stream order because the K_PIC record of a picture travels in
the dbk chain itself, behind every record of the picture before it, and nv_intra and nv_dbf pass their streams
in order. That order does not by itself keep a picture's parameters ahead of a later picture's blocks at a
reader, because the readers sit upstream of nv_intra and nv_dbf. nv_vdec therefore asserts both sides: pictures enter
nv_sao in the order their jobs started in nv_hdr, and a read that goes ahead of a reference in
flight that ``wm`` does not name finds that reference written. The top-level testbench also checks every read of
a reference in flight against the watermark (Top-level test plan, Readers' watermark).

nv_hdr keeps a DPB entry in flight until job_done names its job, so a repeated host tag or a reused slot never
makes a finished reference wait for its rows.

Requesters reach memory through nv_axi's ports. A read (``mem_rd_req_t``: job, sub-ID, 32-byte aligned address,
beats - 1) is requested only with space reserved for all its beats, because read data has no ready. Beats come
back in order per port, and per sub-ID on the reference port, where sub-ID n leaves as AXI ID 8 + n. A write
(``mem_wr_req_t``) is followed by its data beats in request order and answered by one ``mem_wr_rsp_t`` in order,
with ``error`` for an error response and ``dropped`` when a beat fell outside the job's buffers.

========== ========== ====== ============
port       requester  AXI ID credits
========== ========== ====== ============
bs         nv_bsdma   0      8
desc       nv_bsdma   1      4, shared
ps         nv_hdr     1      4, shared
mf         nv_mvd     2      4
ref        nv_inter   8-15   6 per ID
pic        nv_sao     0      write
mfw        nv_sao     1      write
psw        nv_hdr     2      write
========== ========== ====== ============

Units
-----

.. include:: units/nv_axi.rst
.. include:: units/nv_ctl.rst
.. include:: units/nv_bsdma.rst
.. include:: units/nv_hdr.rst
.. include:: units/nv_cabac.rst
.. include:: units/nv_ctu.rst
.. include:: units/nv_resid.rst
.. include:: units/nv_mvd.rst
.. include:: units/nv_inter.rst
.. include:: units/nv_itq.rst
.. include:: units/nv_intra.rst
.. include:: units/nv_dbf.rst
.. include:: units/nv_sao.rst
