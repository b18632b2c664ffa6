Northing-VDEC interface specification
=====================================

Northing-VDEC decodes HEVC Main and Main 10 access units from Annex B byte streams in memory into NV12 or
P010 pictures in memory. The host queues jobs through a 32-bit AXI4-Lite slave, and all memory traffic goes
over one 256-bit AXI4 master. This document specifies what is seen at the ports and registers, fully enough to
verify the block from them.

Parameters and builds
---------------------

Two builds come from one RTL through the parameters of ``nv_vdec``.

============== ===== ===== ====================================================
parameter      large small meaning
============== ===== ===== ====================================================
NUM_STREAMS    16    4     stream contexts (context areas and state tables)
MAX_PIC_WIDTH  4096  1920  largest luma width, and the width of line buffers
MAX_PIC_HEIGHT 2176  1088  largest luma height
MAX_BIT_DEPTH  10    8     largest luma and chroma bit depth
============== ===== ===== ====================================================

Both builds accept CTB sizes 16, 32 and 64, a minimum coding block of 8, transform sizes 4 to 32, PCM,
transquant bypass, tiles, WPP, dependent slices, long-term references, and luma and chroma bit depths that
differ (each from 8 to MAX_BIT_DEPTH). A stream outside its build is refused with an UNSUPPORTED record.

Ports
-----

=================== ====== ======= ==========================================================
port                dir    width   description
=================== ====== ======= ==========================================================
i_clk               in     1       the only clock, 320 MHz
i_rst_n             in     1       synchronous active-low reset, also ARESETn of both buses
s_axil_aw*          in/out         AXI4-Lite write address (awaddr 16 bits, awprot ignored)
s_axil_w*           in/out         AXI4-Lite write data (32 bits, wstrb)
s_axil_b*           in/out         AXI4-Lite write response (bresp)
s_axil_ar*          in/out         AXI4-Lite read address (araddr 16 bits, arprot ignored)
s_axil_r*           in/out         AXI4-Lite read data (rdata 32 bits, rresp)
o_irq               out    1       interrupt, level, registered
m_axi_aw*           out/in         AXI4 write address: awid 4, awaddr 40, awlen 8, awsize, awburst, awcache, awprot
m_axi_w*            out/in         AXI4 write data: wdata 256, wstrb 32, wlast
m_axi_b*            in/out         AXI4 write response: bid 4, bresp
m_axi_ar*           out/in         AXI4 read address: arid 4, araddr 40, arlen 8, arsize, arburst, arcache, arprot
m_axi_r*            in/out         AXI4 read data: rid 4, rdata 256, rresp, rlast
=================== ====== ======= ==========================================================

Each port name carries its direction as a prefix (``i_s_axil_awvalid``, ``o_m_axi_arid``). There is no
write ID or user signal on AXI4-Lite, and the master drives awcache and arcache 4'b0011, awprot and arprot
3'b000, awsize and arsize 3'b101 and awburst and arburst INCR.

Clock and reset
---------------

The subsystem has one clock domain and one reset. While i_rst_n is low every valid and ready output of both
buses is low and o_irq is low. All control state returns to its reset value: the job queue, the completion and
error FIFOs, every stream context and DPB, and every register of the register map. RAM contents are not reset,
and no logic reads a RAM word before writing it in the current picture or job. The first cycle after i_rst_n
rises accepts a register access (awready, wready and arready may be high in that cycle), and a job committed in
that cycle is queued. Because the buses share the reset, no transfer of either bus is in flight across a reset.

Register map
------------

.. include:: regmap.rst

Jobs
----

A job holds one access unit of one stream. The host writes the job record into JOB_W0 to JOB_W11 and writes
JOB_COMMIT. Jobs are dispatched in commit order while CTRL.ENABLE is set and complete in the same order. A job
completes after the last write response of its picture, or when it ends without a picture (an access unit of
parameter sets only, a skipped RASL picture, a refused stream). A finished job waits for room in the completion
FIFO, and the wait does not count toward the job limit.

The job record names the stream, a 16-bit tag that the decoder only echoes, flags, the first bitstream
descriptor and the buffers. The NEW_SEQUENCE flag discards the stream's parameter sets, DPB and POC state before
the job starts. Inside the decoder a job in flight is identified by its queue slot, never by its tag, and a
reference picture is taken as still being written only while the job that writes it has not completed. A host
may therefore repeat tags freely.

A bitstream descriptor gives a buffer, its length, the next descriptor and a LAST flag, so an access unit may
span several buffers. A job follows at most 64 descriptors. A 65th descriptor (a BUS record with detail 3), or a
SLVERR or DECERR on a descriptor read (detail 1), ends the job's bitstream at that point, and decoding continues
as for a truncated access unit.

Output order is the host's. The completion record carries the POC, the DPB slot of the picture, the slots that
its RPS releases, PicOutputFlag, IRAP and NoOutputOfPriorPicsFlag, the conformance window and the stream's
sps_max_num_reorder_pics and latency limit, from which the host bumps pictures as C.5.2 of the standard does.
The conformance window is not applied in memory.

Errors
------

Each error found produces one record in the error FIFO with the stream, tag, POC, slice segment address, CTU
address, NAL unit byte offset in the job, RBSP bit offset in the NAL unit, class, source unit and a detail code.
Records are written in the order in which the units raise their errors. Each unit works through the jobs in
order, so the records of one source unit are in job order, but the front-end units can work on neighbouring
jobs at once and the records of different units may interleave across jobs. Decoding never waits for room in
the error FIFO. A record for a full FIFO is dropped and counted in ERR_DROPPED, and IRQ_STATUS.ERROR_DROPPED is
set.

A record from a slice segment header gives the segment's SliceAddrRs as its slice segment address and the
segment's slice_segment_address as its CTU address. Both are 0 when the failing element comes before
slice_segment_address, and for a record from a parameter set. A record from slice data gives the slice and CTU
being decoded. A segment whose address is not after the previous segment's fails at its slice_segment_address. A
CTU_BITS record gives the bit position that the arithmetic decoder had reached when the CTU began, however far
into the CTU the excess is found.

================ ===== ==========================================================================================
class            value raised when
================ ===== ==========================================================================================
SYNTAX_RANGE     0     a syntax element or a value derived from it lies outside the range the standard allows
CABAC_OFFSET     1     the 9 bits read at arithmetic decoder initialization are 510 or 511
END_OF_SLICE     2     a slice segment reaches the next segment's first CTU, or the end of the picture, without
                       end_of_slice_segment_flag; or a substream ends without end_of_subset_one_bit
RBSP_LEFTOVER    3     bits other than rbsp_slice_segment_trailing_bits and cabac_zero_words follow the end of a
                       slice segment; or a substream ends at another escaped byte position than its entry point
CTU_BITS         4     one CTU consumes more than 5 x RawCtuBits / 3 bits of slice data
TRUNCATED        5     a NAL unit ends before its syntax does
REF_MISSING      6     an RPS entry names a picture that is not in the DPB, or one whose size differs from the
                       current picture's
PARAM_SET        7     a slice names a PPS or SPS that was never received, an active parameter set changes where
                       the standard forbids it, or a PPS limit that depends on the SPS (tile geometry among them)
                       fails when the pair is activated for a picture
SLICE_ORDER      8     a slice segment address is not after the previous segment's, a picture's first slice
                       segment is missing, or a segment in the job starts a second picture or carries another POC
                       or PPS id than the picture's
UNSUPPORTED      9     profile, chroma format, bit depth or picture size outside the build, or a picture that
                       exceeds the job's buffers
WATCHDOG         10    a CTU exceeded CTU_LIMIT cycles in the front end (not counting cycles held by a full
                       output stream), or a job exceeded JOB_LIMIT
BUS              11    an AXI read or write returned SLVERR or DECERR, or a write beat fell outside the job's
                       buffers and was dropped
================ ===== ==========================================================================================

A header error gives the first bit of the failing element. The elements of a slice segment header are checked in
syntax order, so a segment with first_slice_segment_in_pic_flag equal to 0 whose picture has no accepted first
segment is recorded as SLICE_ORDER at that flag (bit 16) before its slice_pic_parameter_set_id is looked at. A
REF_MISSING record gives the first bit of short_term_ref_pic_set_sps_flag, where the RPS syntax of the picture's
first slice segment begins, whichever short-term or long-term entry names the missing picture.

A front-end error aborts the slice: every unit drops the CTU in progress, the bitstream skips to the next NAL
unit, and decoding resumes at the next independent slice segment. Every CTU of the picture that was not decoded
is concealed, so each CTU of each picture is written exactly once. A concealed CTU is copied from the co-located
CTU of the concealment reference (the DPB picture in the RPS with the nearest POC, the earlier one on a tie), or
filled with mid-grey (128, or 512 for 10 bits) when there is none. Its motion is stored as intra. A picture that
has a concealed CTU, or predicts from a damaged picture, is marked damaged in its completion record.

A picture whose only slice header is damaged, so that the job has slice data but no valid slice header, is
concealed whole from the stream's active SPS and the most recent picture of its DPB, and completes with the
status decoded, the damaged flag set, and the POC of that picture plus one. It takes a DPB slot as a short-term
picture.

A CTU watchdog expiry aborts the slice like a front-end error. A job-limit expiry ends its own job. When the job
is still in the front end, the bitstream fetch stops, the rest of the picture is concealed and the job completes
with status aborted. When it has left the front end, the back end finishes it and only the record is written.
Every expiry is handled within 20,000 cycles.

Memory
------

The context area, parameter-set records and memory formats of pictures and motion fields are specified in the
two documents below.

.. include:: paramsets.rst

.. include:: memformats.rst

AXI4 master rules
-----------------

The master issues INCR bursts of full 32-byte beats, at most 16 beats, which never cross a 4 KB boundary. Reads
use the IDs below, with a fixed number of reads outstanding per ID class, so a stalled bitstream fetch never
blocks a pixel fetch. A read is issued only when buffer space for all its beats is reserved, so RREADY is high
whenever the master is out of reset. Reads of one ID are expected back in order, and reads of different IDs in
any order. A write address is issued only once all data beats of the burst are buffered. Write data of one
burst is never interleaved with another's.

=========================================== ========= ===== =====================
traffic                                     direction ID    outstanding reads
=========================================== ========= ===== =====================
bitstream data and the look-ahead scan      read      0     8
descriptors and the parameter-set store     read      1     4
collocated motion field                     read      2     4
reference samples (tiled reference copy)    read      8-15  6 per ID, 48 in all
picture samples and tiled reference copy    write     0
motion field                                write     1
parameter-set store                         write     2
=========================================== ========= ===== =====================

AXI orders nothing between IDs or between reads and writes, so every read-after-write through memory waits for
the write response. Parameter-set reads wait for outstanding parameter-set writes, and reads of a picture still
being written wait until that picture's acknowledged rows pass the rows they need.

Each write is checked against the buffers of the job it belongs to: its luma, chroma and motion-field buffers
(base to base + pitch x largest height, or the motion-field size of the largest picture), its reference copy
(ref_base to ref_base + the two plane sizes) and its stream's context area. A beat outside them is sent with WSTRB 0 and raises one BUS record per burst. A SLVERR or DECERR
on a descriptor or parameter-set read ends the job's bitstream there. On bitstream data, reference or motion
field reads the data is used as zeros and the job continues.

A read burst answered with SLVERR or DECERR is recorded by one unit only, the one that knows the job and the
position the error affects:

================================= ======== ===================================================================
reads                             source   record
================================= ======== ===================================================================
descriptors and bitstream data    nv_bsdma one per failing read, at its byte offset in the job (detail 1 or 2)
reference samples                 nv_inter one per picture waiting on the failing tile, at its CTU
parameter-set store, motion field nv_axi   one per failing burst
================================= ======== ===================================================================

Failing writes and dropped write bursts are recorded by nv_axi.

Requests that meet
------------------

============================================================= ============================================
requests                                                      outcome
============================================================= ============================================
AXI4-Lite read and write of one register in the same cycle    the read returns the value before the write
read and write of different registers in one cycle            both are served, order free
JOB_COMMIT into a queue holding 16 jobs                       refused, STATUS[25] and IRQ bit 3 set
JOB_COMMIT in the cycle a job completes                       the commit sees the queue before the completion
COMP_POP or ERR_POP in the cycle a record is pushed           both happen
a finished job and a full completion FIFO                     the job waits; its job limit is stopped
an error record and a full error FIFO                         the record is dropped and counted
W1C of an IRQ_STATUS bit in the cycle it is set again         the bit stays set
push and pop of a full internal FIFO in one cycle             the push waits (a full FIFO takes no push)
two errors in one cycle from different units                  both recorded, in unit order
============================================================= ============================================
