nv_bsdma
--------

nv_bsdma turns a job's bitstream in memory into RBSP bits for the header parser and the arithmetic decoder. It
walks the job's descriptor chain, reads the buffers, finds start codes, removes emulation-prevention bytes and
writes each NAL unit's RBSP into one of two 2 KB rings. The header port and the data port read the rings 32 bits
at a time at any bit offset. A second, independent copy of the fetch and start-code logic runs up to one job
ahead and hands nv_hdr the first bytes of every VCL NAL unit (the look-ahead), so a slice's end address is known
before its data is decoded.

The unit has two paths with the same front half:

=================== ======================================================================================
module              function
=================== ======================================================================================
nv_bsdma            job hand-off, arbitration of the two read ports, ring selection and the registered ports
nv_bsdma_fetch      descriptor walk, buffer reads, raw beat queue and unpacking to 4 bytes a cycle
nv_bsdma_beatq      raw beat queue: 32 beats of 256 bits in a 1R1W RAM with two output registers, the head
                    always in the first
nv_bsdma_nal        start-code search and emulation-prevention removal, 4 bytes a cycle
nv_bsdma_ring       one RBSP ring: staging, one-port SRAM of 64-bit words, shift register and read port
nv_bsdma_la         look-ahead capture of the first ten bytes of each VCL NAL unit
=================== ======================================================================================

The look-ahead path is fetch, start-code stage and look-ahead capture. The ring path is fetch, start-code stage
and the two rings. Both paths read the whole job, so every bitstream byte is read twice. The cost is small
beside the picture traffic (a 40 Mbit/s stream adds 10 MB/s to a bus that moves several GB/s), and it makes the
look-ahead independent of how far the rings have been consumed. A look-ahead that scanned the ring path's raw
data could only see as far as the rings and the raw queue hold (about 5 KB), while the next slice can be
megabytes away.

Ports
~~~~~

========================== ====== =========================================================================
port                       dir    use
========================== ====== =========================================================================
i_job_valid, i_job         in     job_start_t from nv_ctl
o_job_ready                out    the look-ahead path takes the job
i_kill_valid, i_kill       in     the job limit expired for the named job slot
o_desc_rd_req_*            out    descriptor reads, one beat each (ID 1, shared with nv_hdr's ps port)
i_desc_rd_data_*           in     descriptor data, one beat per read
o_bs_rd_req_*              out    bitstream reads of up to 8 beats (ID 0)
i_bs_rd_data_*             in     bitstream data in request order
o_hring, i_hring_ctl       out/in header port (nv_hdr)
o_dring, i_dring_ctl       out/in data port (nv_cabac)
o_la_valid, o_la           out    look-ahead records (nv_hdr), with i_la_ready
o_err_valid, o_err         out    BUS error events, one cycle each
========================== ====== =========================================================================

The build parameters (NUM_STREAMS, MAX_PIC_WIDTH, MAX_PIC_HEIGHT, MAX_BIT_DEPTH) do not shape this unit.

Fetch
~~~~~

Descriptors
^^^^^^^^^^^

Each path reads the job's descriptors itself, one 32-byte beat per descriptor with at most one read outstanding
per path, so the desc port never has more than two reads outstanding. A descriptor is read as soon as the
previous one has arrived and the one-entry holding register is free, so the next buffer's descriptor is fetched
while the current buffer is read. Bytes 0 to 4 give the buffer address (40 bits), bytes 8 to 11 the length,
byte 12 bit 0 the LAST flag and bytes 16 to 20 the next descriptor's address. Address bits [4:0] of a
descriptor address are ignored. A buffer of length zero is skipped. The chain ends at a descriptor with LAST, at
a descriptor read with an error response, or when 64 descriptors have been used and the 64th is not LAST. The
65th descriptor is never read.

Buffer reads
^^^^^^^^^^^^

A buffer is read in bursts of up to 8 beats from 32-byte aligned addresses. A burst stops at the buffer's end
and at a 4 KB boundary. A read is requested only when the path holds fewer than 4 reads (it has half of the
port's 8 credits) and the raw beat queue has room for every beat of the read on top of the beats already
reserved. Read data has no ready, so this reservation is what keeps the queue from overflowing. The bursts and
the reservation are computed from a registered span (bytes from the aligned read address to the buffer's end),
so the request logic needs one 33-bit compare and one subtract a cycle.

Beats return in request order. A per-path FIFO of the requests' first and last byte positions marks the first
beat of a buffer with its start byte and the last one with its end byte. The top level keeps one FIFO of owners
per shared port (2 entries for descriptors, 8 for bitstream reads) and steers each returning beat or descriptor
to the path that asked for it. Requests of the two paths are granted round-robin, and a grant holds while its
request waits for ready, so a request never changes while it is presented.

A beat with an error response arrives with zero data and is used as zeros, as the architecture requires. When
the job's data ends (after the LAST buffer, a descriptor error, the limit or a kill) the path waits for its
outstanding reads to return and then writes a job-end marker into its beat queue. The next job's reads start
only after the marker is written.

Unpacking
^^^^^^^^^

The head of the beat queue is presented as up to four bytes from the current byte pointer (fewer at the end of
a buffer's valid range). The start-code stage takes 0 to 4 of them a cycle. A beat is popped when its last valid
byte is taken, and a marker when the stage takes it.

Start codes and emulation prevention
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

nv_bsdma_nal keeps its state across buffers and bursts and resets it only at a job's end, so a start code or an
emulation-prevention byte split over two buffers is found like any other. It examines up to four bytes a cycle in
order with these rules (z is the count of zero bytes just seen, at most 2):

=============== ========================= =====================================================================
mode            byte                      action
=============== ========================= =====================================================================
search          00                        z increments
search          01 with z = 2             start code: a NAL unit opens at the next byte
search          other                     dropped, z = 0 (bytes outside NAL units are skipped silently)
NAL             00 with z = 2             the NAL unit ends before the two pending zeros (they and this zero are
                                          trailing bytes of the byte stream), search with z = 2
NAL             01 with z = 2             the NAL unit ends before the two pending zeros and the next one opens
NAL             03 with z = 2             emulation-prevention byte: dropped, z = 0, the next RBSP byte is
                                          flagged
NAL             other                     RBSP byte, z counts zeros
job end         (marker)                  an open NAL unit ends before its pending zeros, then the job ends
=============== ========================= =====================================================================

The zeros that may turn out to be trailing bytes are written to the ring but reported as pending, and the ring
shows no byte of a 64-bit word until every byte of it is known to belong to the RBSP. The RBSP therefore never
includes trailing zero bytes. The 03 that follows a final cabac_zero_word is an ordinary emulation-prevention
byte (7.3.1.1 of the standard removes it because its position i + 2 is inside the NAL unit), so it never
reaches the ring. The cabac_zero_words themselves are RBSP bytes and are delivered for the check of
rbsp_slice_segment_trailing_bits. A group of four bytes stops after a start code or a NAL unit's end, so each
output record holds bytes of one NAL unit only. Sequences the standard forbids inside a NAL unit (00 00 02) are
passed on as data.

Rings
~~~~~

Write side
^^^^^^^^^^

NAL units go to the two rings strictly alternately, and a job-end marker takes the next ring like a NAL unit.
A record that opens a NAL unit waits until its ring is free. Bytes enter a 16-byte staging register at up to 4 a
cycle. A 64-bit word is written to the ring's SRAM when its 8 bytes are all committed (none of them a pending
zero), and the final partial word is written when the NAL unit closes, with its unused bytes zero. The SRAM holds
72-bit words: 64 data bits and one flag per byte that marks an emulation-prevention byte removed just before it.
The ring holds 256 words (2 KB). The writer stalls while all 256 words hold data the reader has not fetched, and
a NAL unit larger than 2 KB flows through the ring as the reader consumes it.

Read side
^^^^^^^^^

The reader fetches words into a 192-bit shift register whose top 32 bits are the window. A word is read when the
register and the word in flight leave room for it (at most 128 bits held), and the reader has priority on the
SRAM's single port, so the writer uses the cycles the reader leaves. Each port advance shifts the register and
the flag vector left by 0 to 32 bits. The next state is a barrel insertion keyed by the registered bit count
followed by the shift keyed by the consumer's advance. The advance arrives late in the cycle, so avail and the
count of passed emulation-prevention flags are prepared for each of the 33 advances and selected by it, and the
bit position and the removed-byte count add it in their low bits only and select a precomputed increment of the
high bits. The advance thus meets the 6-level shift, one selection and a short add.

=================== =====================================================================================
field               value
=================== =====================================================================================
valid               a NAL unit or job-end marker is attached. A NAL unit is shown once its two header
                    bytes have arrived or it has ended
window              the 32 RBSP bits at the read pointer, MSB first, with the bits beyond avail zero
avail               min(32, RBSP bits held in the shift register)
nal_end             the NAL unit has ended and all its bits are in the shift register, so avail below 32
                    means the end
bit_pos             bits advanced since the first bit of the NAL unit header
removed             emulation-prevention bytes removed before the RBSP byte at the pointer, including one
                    directly before that byte, valid whenever avail is above 0 or nal_end is set. A 03
                    after a final cabac_zero_word has no RBSP byte after it and is not counted
nal_offset          byte offset of the first header byte in the job's byte stream
nal_type            nal_unit_type from the header, or 63 for a NAL unit with no bytes
temporal_id_plus1   from the header
job_end             the entry is the job-end marker
job                 job slot
=================== =====================================================================================

The escaped position of the pointer is bit_pos / 8 + removed, as the interface defines it.

Header and data ports
^^^^^^^^^^^^^^^^^^^^^

The header port shows the rings in allocation order. handover or done moves it to the other ring. handover marks
the ring as owned by the data port, which shows the oldest handed-over ring that is not done. Both rings can be
owned by the data port at once (nv_hdr may hand over the next slice while nv_cabac decodes the current one), and
the data port then keeps the older one until it is done. advance, handover and done are routed only to the ring
a port shows. done on a NAL unit that is still arriving puts the ring in drop mode: its remaining bytes are
accepted and discarded, and the ring is freed when the NAL unit ends. handover of a job-end marker is an error
caught by an assertion.

Each port is a register loaded from the next state of the ring it will show, so the consumers' paths start at a
register and meet no ring select. The ports show exactly what a select of the rings' own registers would show,
in the same cycle, which the assertions p_hring_copy and p_dring_copy check in every simulation.

Look-ahead
~~~~~~~~~~

The look-ahead path pops the job from nv_ctl and passes it to the ring path through a one-entry hand-off
register, and pops the next job only when the ring path has taken the previous one, so it is at most one job
ahead. Its start-code stage feeds nv_bsdma_la, which captures the first ten bytes of every NAL unit (the
two-byte header and the first 64 RBSP bits, emulation prevention already removed). For every NAL unit with a
nal_unit_type of 0 to 31 (any layer, reserved types included, because nv_hdr pops one record for each such NAL
unit), a record is pushed when ten bytes are captured or the NAL unit ends, and missing bytes read as zero. A NAL
unit without bytes gives no record. After the job's marker a record with job_end follows. Records leave through
a 2-entry FIFO with a registered output.

Both paths scan at 4 bytes a cycle (1.28 GB/s at 320 MHz), far above the rate at which the decoder consumes the
stream, and the look-ahead path is limited only by its 4 reads of 8 beats in flight (1 KB per memory latency,
about 4.5 bytes a cycle at the model's 225-cycle mean latency). The time the look-ahead needs to reach the next
slice is the size of the current slice divided by that rate, which it overlaps with the previous job.

Jobs, kills and reset
~~~~~~~~~~~~~~~~~~~~~

A kill names a job slot. It applies to the job a path is working on, to the job in the hand-off register, and to
a job popped or started in the cycle of the kill. A killed path stops requesting descriptors and data, drops the
data of reads still outstanding and writes its marker once they have returned. Data already in the raw beat
queue (at most 1 KB) still passes through the start-code stage, so the header port shows the killed job's NAL
units that were already buffered, the last one possibly cut short, and then the job-end marker. nv_hdr must
finish those entries with done. A kill for a slot that nv_bsdma has finished or not yet popped is ignored.

The two paths read the same bytes and so find the same NAL units, and nv_hdr relies on one look-ahead record
for each NAL unit of type 0 to 31 that the header port shows. Two cases break that pairing. After a kill each
path stops at its own point, so the killed job's look-ahead records and header-port NAL units can differ in
number, and only the job_end record of each is certain. A read that returns an error on one path and data on
the other (a memory that fails intermittently) gives the two paths different bytes. nv_hdr must therefore
treat look-ahead records of a killed job as advisory and drain them up to the job_end record.

While i_rst_n is low, o_job_ready, both read requests, both ports, o_la_valid and o_err_valid are low, and the
first cycle after reset accepts a job.

Errors
~~~~~~

Every record has class BUS, is raised by the ring path only and carries the job slot. The slice and CTU
addresses and the bit offset are zero. nv_axi raises no record for the unit's reads, so each failing read is
recorded once.

====== ===================== ==================================================================================
detail name                  nal_offset and meaning
====== ===================== ==================================================================================
0x01   descriptor error      job offset where the data stops. A descriptor read had an error response, and the
                             job's data ends there
0x02   data error            job offset of the first byte of the read. One record is given per read with an
                             error beat, and the data is used as zeros
0x03   descriptor limit      job offset where the data stops, after 64 descriptors without LAST
====== ===================== ==================================================================================

A data-error record takes the output before a waiting descriptor record. Data errors can only come from reads
already issued, so a descriptor record waits for at most the beats in flight.

Storage and FIFO depths
~~~~~~~~~~~~~~~~~~~~~~~

=========================== ============ ==========================================================================
storage                     size         reason
=========================== ============ ==========================================================================
raw beat queue (per path)   32 x 256 bit 4 reads of up to 8 beats are reserved in it, so a path keeps its
                                         full share of the port's credits in flight
read info FIFO (per path)   4            one entry per outstanding read
descriptor holding register 1            one descriptor ahead of the buffer being read hides the descriptor
                                         latency for buffers longer than one latency of data
ring SRAM (per ring)        256 x 72 bit 2 KB of RBSP with one EPB flag per byte
staging (per ring)          16 bytes     takes 4 bytes a cycle while a word waits for the SRAM port or for
                                         pending zeros to resolve
shift register (per ring)   192 bits     32-bit window plus room for one word in flight and one arriving
descriptor owner FIFO       2            at most one descriptor read per path
bitstream owner FIFO        8            the port's credits
look-ahead output FIFO      2            registered output, whose head nv_hdr peeks at while parsing a slice
=========================== ============ ==========================================================================

Deadlock freedom
~~~~~~~~~~~~~~~~

The ring path never waits on the look-ahead path except for the job hand-off, which the look-ahead path fills
as soon as it is free, and the look-ahead path waits only on nv_hdr popping records, which nv_hdr does in NAL
unit order for NAL units it has already taken from the header port. Each path has its own credits and beat
queue, so a stalled ring path (rings full while nv_cabac decodes) never blocks the look-ahead reads, and read
data is never refused. The rings drain as long as the consumers advance or finish NAL units. A ring's writer
waits only for SRAM room, which the reader frees by fetching words, and a word is only withheld from the reader
while some of its bytes are pending zeros, which the next byte or the NAL unit's end resolves.

Assertions and formal proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every module ends with concurrent assertions: request and record stability under backpressure, credit and queue
bounds, no beat or descriptor without an outstanding read, no 4 KB crossing, advance never above avail, no
handover of a marker, staging and shift-register bounds, no ring overrun, and ring ordering. The ordering
assertion (a_ring_order in nv_bsdma_ring) compares every valid window bit with a copy of the bytes the ring
accepted, indexed by their position in the NAL unit, and runs in every simulation.

dv/formal/bsdma/run proves the ordering property and the ring's other assertions by bounded model checking of
a 2-word ring (16 bytes) from reset. The harness allows any legal sequence of allocations, writes of 0 to 4
bytes with any pending-zero count the bytes allow, closes, advances up to avail and dones. Each written byte is
either zero or its position in the NAL unit, which makes a lost, repeated or reordered byte visible without
changing what the ring does (it never looks at data except the two header bytes). The property is stated for
one byte position left free by the solver: wherever that byte's bits show in the window, they are the bits
written. That is the same statement as a_ring_order for every position at once, whose copy of the accepted
bytes is too costly for the solver and is left out of the proof. The RAM wrapper is replaced by a plain
one-port memory of the same timing, because the wrapper's own assertion uses an implication that the formal
front end does not read.

=========== ============================================== ========= ==================================
task        advances                                       depth     result
=========== ============================================== ========= ==================================
bits        any 0 to 32 bits                               10 cycles passes (about 1 minute)
bytes       whole bytes (0, 8, 16, 24 or 32 bits)          12 cycles passes (about 3 minutes)
wrap        cover: the window shows bytes written after    12 cycles reached at cycle 11
            the writer wrapped the ring
=========== ============================================== ========= ==================================

Two faults planted in copies of the ring (the staging shift off by one byte, and a word write allowed to take
the SRAM port from a read) made the bytes and bits tasks fail within seconds. The proofs are bounded. Ten
cycles from reset do not reach a wrapped word at bit granularity, and twelve reach it only at byte
granularity, so the wrap itself is proved only for byte-granular advances. Deeper runs grow about four times
in run time per cycle (13 cycles at byte granularity took 14 minutes).

Verification
~~~~~~~~~~~~

The testbench (dv/bsdma) builds random jobs of random NAL units whose payloads are rich in 00 to 03 bytes,
escapes them itself, adds leading zero_bytes and trailing zero bytes, and splits each byte stream over random
buffers at random, unaligned addresses with zero-length buffers mixed in. Its memory model has random latency,
request backpressure and gaps between beats on both ports. A reference parser written from the byte-stream
syntax and nal_unit() of the standard gives the expected NAL units, and is itself checked against the
generator on clean jobs. A header consumer and a data consumer read both ports with random advances of 0 to 32
bits and random stalls, hand over at random byte positions, sometimes finish early, and check every window
bit, avail, nal_end, bit_pos, removed, nal_offset, nal_type and temporal_id_plus1. Look-ahead records and error
records are checked against the reference, and the model flags more than 2 descriptor or 8 bitstream reads
outstanding and any misaligned or 4 KB crossing burst.

=============== ===================================================================================================
test            what it adds
=============== ===================================================================================================
basic           3 small jobs, no backpressure
random          20 jobs, latency 50 to 400 cycles, cabac_zero_words after some NAL units
large_nal       NAL units up to 9 KB, larger than a ring
epb_split       buffer boundaries forced inside every 00 00 03 03 of the escaped stream, cabac_zero_words
desc_error      error response on a descriptor of every other job
desc_limit      a descriptor that links to itself, ends after 64 buffers with a limit record
data_error      an error beat inside a buffer of every other job, data as zeros and exactly one record for it
kill            a long job killed while on the header port, and a job killed 0 to 3 cycles after it is taken
rate            one 16 KB NAL unit read at 32 bits a cycle, failing below 3.5 RBSP bytes a cycle
reset           reset in mid-traffic, outputs checked during reset, then a fresh set of jobs
random_state    the random test from a random initial state of the unit
=============== ===================================================================================================

In the kill test the killed jobs' NAL units are checked as prefixes of the reference (the cut is not
predictable), and the test fails if a killed job was not cut short.

Status
~~~~~~

Built: every function above. The unit passes Verilator -Wall and slang with no waiver of its own (the
packages' unused parameters are reported when the unit is linted alone) and the synthesis front-end check.
All eleven tests pass (make test-bsdma), data_error now requiring exactly one record for each errored read
since nv_axi no longer records the unit's reads, and the bounded ring proofs pass at the depths given above
(dv/formal/bsdma/run bits, bytes and wrap). The rate test measured 3.97 to 3.99 RBSP bytes a cycle through the
header port.

Timing, by ``make synth`` (the synthesis estimate of the layout at the slow corner and 320 MHz, large build):
the unit's worst slack is -19 ps. The misses are all in the bin loop. Two are a register and one inverter,
driving the data port (valid, -19 ps, and avail, -16 ps), whose time the synthesis shares with nv_cabac and
gives this side about 110 ps of, so no logic of the unit is left on them. The third is the consumer's advance,
which reaches the data port's removed count 7 ps late. Every path inside the unit has at least 86 ps to spare.
Before the ports were registered and the advance's sums prepared, the unit missed by 73 ps at the data port's
ring select. Holding the data port inverted, so that its flip-flops drive the port without the inverter, made
the worst slack 1 ps worse in a run on the same design and was taken back. The ports show the same values in
the same cycles as before (p_hring_copy and p_dring_copy), and ``make perf-bins`` still measures 1.256 bins a
busy cycle.

Not done: the proof is bounded and covers the ring alone. The look-ahead path's bitstream reads and the raw beat
queue are covered by simulation only, and nothing checks the unit against nv_hdr and nv_cabac apart from the
top-level tests. Bytes outside NAL units and forbidden sequences inside them are not reported as errors.
