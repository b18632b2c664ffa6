Register map
============

The host reaches Northing-VDEC through a 32-bit AXI4-Lite slave with 16-bit byte addresses. Registers are word
aligned and the two low address bits are ignored. A write strobe other than ``4'b1111`` is treated as a full
write. A mapped address answers OKAY and an unmapped one answers SLVERR, in which case a read returns 0 and a
write changes nothing.

Access types:

======  ======================================================================
Type    Meaning
======  ======================================================================
RO      read-only, writes are ignored
RW      read and write
W1C     a write of one clears the bit, a write of zero leaves it
WO      write-only with the side effect named, reads return 0
======  ======================================================================

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 12 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4E560100
     - [31:16] 0x4E56, [15:8] major version 1, [7:0] minor version 0
   * - 0x0004
     - BUILD
     - RO
     - build
     - [7:0] NUM_STREAMS, [11:8] MAX_BIT_DEPTH
   * - 0x0008
     - MAX_SIZE
     - RO
     - build
     - [15:0] MAX_PIC_WIDTH, [31:16] MAX_PIC_HEIGHT
   * - 0x0010
     - CTRL
     - RW
     - 0
     - [0] ENABLE: queued jobs are dispatched while set. Clearing it lets running jobs finish.
   * - 0x0014
     - STATUS
     - RO
     - 0
     - [4:0] jobs queued or running, [12:8] completion records held, [22:16] error records held,
       [24] queue full, [25] last commit refused, [26] busy
   * - 0x0018
     - IRQ_STATUS
     - W1C
     - 0
     - [0] COMPLETION (a record entered the completion FIFO), [1] ERROR (a record entered the error FIFO),
       [2] ERROR_DROPPED, [3] COMMIT_REFUSED, [4] WATCHDOG (a CTU or job limit expired),
       [5] FATAL (a memory response was lost: a back-end stage stalled past the CTU watchdog)
   * - 0x001C
     - IRQ_ENABLE
     - RW
     - 0
     - same bits as IRQ_STATUS. ``o_irq`` is the OR of (IRQ_STATUS & IRQ_ENABLE), registered.
   * - 0x0020
     - CTU_LIMIT
     - RW
     - 0x00030D40
     - cycles a CTU may take in the front end (200,000), 0 turns the watchdog off
   * - 0x0024
     - JOB_LIMIT
     - RW
     - 0x04000000
     - cycles a job may take from its start to its last write response, 0 turns the limit off
   * - 0x0028
     - ERR_DROPPED
     - RW
     - 0
     - [31:0] error records dropped because the FIFO or an event queue on the way to it was full, saturating at
       0xFFFFFFFF (a write sets it)
   * - 0x0100-0x013C
     - JOB_W0..JOB_W15
     - RW
     - 0
     - staging of the job record (below)
   * - 0x0140
     - JOB_COMMIT
     - WO
     - \-
     - a write copies JOB_W0..15 into the job queue, or is refused when 16 jobs are queued or running
       (STATUS[25] and IRQ bit 3 are set, nothing else changes)
   * - 0x0200+8*s
     - CTX_BASE_LO[s]
     - RW
     - 0
     - base [31:0] of the context area of stream s (4 KB aligned), s < NUM_STREAMS
   * - 0x0204+8*s
     - CTX_BASE_HI[s]
     - RW
     - 0
     - [7:0] base [39:32]
   * - 0x0300-0x031C
     - COMP_W0..COMP_W7
     - RO
     - 0
     - head of the completion FIFO (below), COMP_W0[0] = 0 when it is empty
   * - 0x0320
     - COMP_POP
     - WO
     - \-
     - a write drops the head record (no effect when empty)
   * - 0x0400-0x0414
     - ERR_W0..ERR_W5
     - RO
     - 0
     - head of the error FIFO (below), ERR_W0[0] = 0 when it is empty
   * - 0x0420
     - ERR_POP
     - WO
     - \-
     - a write drops the head record (no effect when empty)
   * - 0x0500/0x0504
     - PERF_CYCLES_LO/HI
     - RW
     - 0
     - cycles while any job is queued or running. A read of LO latches HI.
   * - 0x0508/0x050C
     - PERF_CTUS_LO/HI
     - RW
     - 0
     - CTUs issued by the front end (decoded or concealed)
   * - 0x0510/0x0514
     - PERF_BINS_LO/HI
     - RW
     - 0
     - bins decoded by the arithmetic decoder
   * - 0x0518/0x051C
     - PERF_CABAC_BUSY_LO/HI
     - RW
     - 0
     - cycles the arithmetic decoder was busy

Every offset not listed, and CTX_BASE words of streams at or above NUM_STREAMS, is unmapped.

Register details
----------------

Bits that a field table does not name read as 0, except in the JOB_W words, CTX_BASE_LO and the limits, which
hold all 32 bits as written. CTX_BASE_LO keeps its low 12 bits, but the hardware treats them as 0.

A performance counter is 64 bits wide. A read of its LO word returns the low half and copies the high half, as it
stands in that cycle, into a latch that a read of the HI word returns, so LO then HI gives a consistent value. A
write of LO or HI sets that half, and the count of the cycle of the write is lost. The HI latch is 0 until the
first read of LO.

IRQ_STATUS bits are set by events and cleared by writing one. An event in the cycle of the clearing write wins,
so the bit stays set.

Job record
----------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Fields
   * - JOB_W0
     - [3:0] stream, [15:8] flags (bit 8 NEW_SEQUENCE), [31:16] tag
   * - JOB_W1/W2
     - address of the first descriptor, [31:0] and [39:32]
   * - JOB_W3/W4
     - luma base, [31:0] and [39:32]
   * - JOB_W5/W6
     - chroma base, [31:0] and [39:32]
   * - JOB_W7/W8
     - motion-field base, [31:0] and [39:32]
   * - JOB_W9
     - [15:0] pitch in bytes (a multiple of 64)
   * - JOB_W10
     - [15:0] largest width, [31:16] largest height that the buffers hold
   * - JOB_W11/W12
     - reference-copy base, [31:0] and [39:32] (256-byte aligned), where the luma tile plane starts
   * - JOB_W13
     - size of the reference copy's luma plane in bytes (a multiple of 256), so the CbCr tile plane starts at
       the base plus this size
   * - JOB_W14
     - size of the reference copy's CbCr plane in bytes (a multiple of 256)
   * - JOB_W15
     - reserved, held as written and not used

The commit also takes the context base of the job's stream from CTX_BASE of that stream, as it stands at the
commit.

The job's picture writes must fall inside its write windows, each from its base (inclusive) to its end
(exclusive), or they are dropped with a BUS record (detail kind 2). A beat is inside a window when all 32 of
its bytes are.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Window
     - Writes
     - End
   * - luma
     - picture, ID 0
     - luma base + pitch x largest height
   * - chroma
     - picture, ID 0
     - chroma base + pitch x ceil(largest height / 2)
   * - reference copy
     - picture, ID 0
     - reference-copy base + JOB_W13 + JOB_W14
   * - motion field
     - motion field, ID 1
     - motion-field base + 256 x ceil(largest width / 64) x ceil(largest height / 64)
   * - context area
     - parameter sets, ID 2
     - context base (low 12 bits taken as 0) + 0x30000

The ends are computed modulo 2^40.

Bitstream descriptor
--------------------

A descriptor is 32 bytes in memory and 32-byte aligned.

=======  ==============================================
Bytes    Field
=======  ==============================================
0-7      buffer address (40 bits used)
8-11     length in bytes
12-15    flags, [0] LAST
16-23    address of the next descriptor
24-31    reserved
=======  ==============================================

Completion record
-----------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Fields
   * - COMP_W0
     - [0] valid, [2:1] status (0 decoded, 1 no picture, 2 skipped RASL, 3 aborted), [3] damaged, [7:4] stream,
       [31:16] tag
   * - COMP_W1
     - POC
   * - COMP_W2
     - [3:0] DPB slot, [4] PicOutputFlag, [5] IRAP, [6] NoOutputOfPriorPicsFlag, [7] not stored (no DPB slot was
       free, so the picture is not kept for reference and [3:0] and [31:16] are 0), [11:8] sps_max_num_reorder_pics,
       [15:12] sps_max_dec_pic_buffering_minus1, [31:16] release mask (DPB slots that this picture's RPS releases)
   * - COMP_W3
     - sps_max_latency_increase_plus1 of the highest sub-layer (0 means no limit), from which the host derives
       SpsMaxLatencyPictures with COMP_W2[11:8]
   * - COMP_W4
     - [15:0] conformance window left, [31:16] right offset, in luma samples
   * - COMP_W5
     - [15:0] conformance window top, [31:16] bottom offset
   * - COMP_W6
     - [15:0] error records of the job, [31:16] concealed CTUs
   * - COMP_W7
     - cycles from the job's start to its completion

COMP_W2[6] is 1 for a CRA picture with NoRaslOutputFlag 1, no_output_of_prior_pics_flag for an IDR or BLA
picture (the first picture of a stream included), and 0 for every other picture. The first picture decoded after
NEW_SEQUENCE, in that job or a later one, releases no slot and reports a release mask of 0, because the flag has
already discarded the DPB. The host frees the stream's slots itself when it commits NEW_SEQUENCE.

Error record
------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Word
     - Fields
   * - ERR_W0
     - [0] valid, [4:1] class, [11:8] stream, [23:16] detail, [31:24] source unit
   * - ERR_W1
     - [15:0] tag
   * - ERR_W2
     - POC of the job's picture, 0 before slice_pic_order_cnt_lsb of its first slice segment header (below)
   * - ERR_W3
     - [15:0] slice segment address, [31:16] CTU address (raster)
   * - ERR_W4
     - NAL unit byte offset in the job
   * - ERR_W5
     - RBSP bit offset in the NAL unit

Error classes:

=====  ==============  =====  ==============
Code   Class           Code   Class
=====  ==============  =====  ==============
0      SYNTAX_RANGE    6      REF_MISSING
1      CABAC_OFFSET    7      PARAM_SET
2      END_OF_SLICE    8      SLICE_ORDER
3      RBSP_LEFTOVER   9      UNSUPPORTED
4      CTU_BITS        10     WATCHDOG
5      TRUNCATED       11     BUS
=====  ==============  =====  ==============

Source units:

=====  ===========  =====  ===================================
Code   Unit         Code   Unit
=====  ===========  =====  ===================================
0      nv_axi       7      nv_inter
1      nv_bsdma     8      nv_intra
2      nv_hdr       9      nv_dbf
3      nv_ctu       10     nv_sao
4      nv_resid     11     nv_ctl, CTU watchdog
5      nv_mvd       12     nv_ctl, job limit
6      nv_itq       13     nv_ctl, concealment control
=====  ===========  =====  ===================================

The detail byte is defined by the source unit. The codes of nv_ctl and nv_axi are given in their unit
documents. Source 5 raises no record, because nv_axi records failing motion-field reads. A record raised before
slice_pic_order_cnt_lsb of the picture's first slice segment header has POC 0. From that element on, a record at
the element included, it has the POC derived from that header (0 for an IDR picture from the place of the
element). Once the header parser has reported the picture, which for a decoded picture follows the RPS and for a
picture concealed whole comes at its end, the POC is that of the completion record (COMP_W1). The records of a
picture concealed whole therefore carry the POC derived from its header, which can differ from its completion's.

Requests that meet
------------------

============================================  =====================================================
Requests                                      Outcome
============================================  =====================================================
read and write of one register, same cycle    the read returns the value before the write
COMP_POP or ERR_POP in the cycle of a push    both happen
push into the full completion FIFO            never happens, the finished job waits for room
record for the full error FIFO                dropped and counted in ERR_DROPPED
errors of two units in one cycle              both recorded, in the order of the source codes
commit into a full queue                      refused
commit and completion in one cycle            the commit sees the queue as it was, the completed
                                              slot is free from the next cycle
IRQ_STATUS event and W1C of the same bit      the bit stays set
============================================  =====================================================
