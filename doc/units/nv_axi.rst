nv_axi
------

nv_axi is the only AXI4 master of Northing-VDEC. It takes read requests from five requester ports and write
bursts from three, issues them on one 256-bit AXI4 interface with 40-bit addresses and 4-bit IDs, and returns
read data and write responses to the requesters. It checks every written beat against the buffer windows of the
job that wrote it and reports error responses and dropped writes to the error manager in nv_ctl.

Every AXI channel passes through a register slice. AR, AW and W leave through two-entry skid buffers (nv_skid),
so no output depends on an input of the same cycle. R and B enter through a plain register, because RREADY and
BREADY are held high from the second cycle after reset and never drop.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port group
     - Direction
     - Use
   * - ``o_m_axi_*``, ``i_m_axi_*``
     - both
     - AXI4 master, all five channels
   * - ``bs_rd``
     - in
     - bitstream reads of nv_bsdma, ID 0
   * - ``desc_rd``
     - in
     - descriptor reads of nv_bsdma, ID 1
   * - ``ps_rd``
     - in
     - parameter-set reads of nv_hdr, ID 1
   * - ``mf_rd``
     - in
     - collocated motion-field reads of nv_mvd, ID 2
   * - ``ref_rd``
     - in
     - reference reads of nv_inter, ID 8 + ``sub_id``
   * - ``pic_wr``
     - in
     - picture writes of nv_sao, ID 0
   * - ``mfw_wr``
     - in
     - motion-field writes of nv_sao, ID 1
   * - ``psw_wr``
     - in
     - parameter-set writes of nv_hdr, ID 2
   * - ``i_bounds*``
     - in
     - buffer windows of one job slot, from nv_ctl
   * - ``o_err_valid``, ``o_err``
     - out
     - BUS error events, source ``ERR_SRC_AXI``
   * - ``o_err_lost``, ``o_err_lost_job``
     - out
     - one bit per event queue, set for an event that found the queue full in the cycle before, with its job
   * - ``o_err_busy``
     - out
     - one bit per job slot, set while an event of the job is raised or queued here, one cycle late

Every burst is INCR with AxSIZE 5 (32 bytes), AxCACHE ``4'b0011`` and AxPROT ``3'b000``. AxLEN is the
requester's ``len``. Requesters guarantee 32-byte alignment and that no burst crosses a 4 KB boundary, and nv_axi
asserts both.

Read path
~~~~~~~~~

Each read port has a two-entry request slice at its input. A round-robin arbiter picks one request a cycle among
the ports whose ID class has a credit left and whose AR slice has room. The descriptor and parameter-set ports
share the control class and take turns when both wait, so neither can starve the other.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Class
     - AXI ID
     - Credits
     - Ports
   * - bitstream
     - 0
     - 8
     - bs
   * - control
     - 1
     - 4
     - desc, ps
   * - motion field
     - 2
     - 4
     - mf
   * - reference n (0 to 7)
     - 8 + n
     - 6 each
     - ref with ``sub_id`` n

A credit is one outstanding burst. It is taken when the request is granted and returned with the last beat of
the burst. Whether a class has a credit left is kept in a register computed from the next credit count, so the
arbiter's path starts at a flip-flop rather than at a counter compare. The 64 credits bound the outstanding reads, so a stalled bitstream fetch never holds up a pixel fetch.
Every class keeps a queue, as deep as its credits, of the job of each outstanding burst and, for the control
class, which of the two ports asked. Reads of one ID return in order, so the head of that queue names the owner
of every beat.

A requester issues a read only when it has room for all of its beats, so read data has no ready and RREADY stays
high. A beat reaches the requester two cycles after it is taken from the bus (R register, then the output
register). The five data outputs share one register, because at most one beat arrives in a cycle, and only the
valid of the owning port is raised. ``sub_id`` carries the reference ID minus 8 on the ref port and is 0 on the
others.

A SLVERR or DECERR response marks the beat with ``error`` and its data is replaced by zero. On the ps and mf ports
the first failing beat of a burst raises one BUS event for the burst. Failing bursts of the bs, desc and ref
ports raise no event here, because nv_bsdma and nv_inter record them (see the AXI4 master rules of the interface
specification).

Write path
~~~~~~~~~~

Each write port has a request queue of two entries and a beat buffer of 32 beats (a 1R1W RAM of 289-bit words:
data, strobes and the requester's ``last``). A burst is complete when its request is queued and its last beat is
buffered. Data may arrive before or after its request. A round-robin arbiter grants one complete burst a cycle
when the AW slice and the four-entry queue of bursts to send both have room, and the port has fewer than eight
bursts waiting for a response. The grant issues AW at once, so AW never precedes any of its data into nv_axi.

The beats of granted bursts are sent in AW order through a three-stage pipeline. The first stage reads the beat
from the port's buffer and the job's windows from the bounds RAM, and computes the beat address inside its 4 KB
page and the address just past it. The end address takes the next page from an increment that runs beside the
offset add, because a beat never crosses a page. The second stage compares the beat with every window (ten
40-bit compares) and registers the results with the beat. The third stage selects the windows of the beat's port, clears the strobes of a beat outside them and
hands it to the W slice. Each stage moves when the one after it is empty or moving, so the pipeline stalls on
WREADY, and a RAM keeps its output while it is not read, so a beat stalled in the second stage stays valid.

Write bounds
^^^^^^^^^^^^

nv_ctl loads the windows of a job slot (``job_bounds_t``) when it dispatches the job. They are kept in a
16-entry RAM indexed by the job slot, and a load that meets a read of the same slot is forwarded. A window is
``lo`` inclusive to ``hi`` exclusive, and a beat is inside it when all 32 of its bytes are.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Port
     - Windows the beat must fall in
   * - pic
     - luma, chroma or reference copy
   * - mfw
     - motion field
   * - psw
     - context area

A beat outside its windows is sent with WSTRB zero, so the memory is not changed but the burst keeps its length.
The burst's response then has ``dropped`` set and one BUS event is raised for it, whose ERR_W4 and ERR_W5 fields
carry bits [31:0] and [39:32] of the address of the first dropped beat.

Write responses
^^^^^^^^^^^^^^^

B is taken into a register every cycle. Its ID selects the port, and the port's queues of outstanding bursts
give the job and the drop flag in issue order, because the memory returns the writes of one ID in order. The
response reaches the requester one cycle after B is registered, with ``error`` set for SLVERR or DECERR and
``dropped`` as above. An error response raises one BUS event.

Error events
~~~~~~~~~~~~

Read responses, dropped bursts and write responses each feed a four-entry event queue, and a round-robin picks
one event a cycle for ``o_err``. Each source can raise at most one event a cycle and at most one a burst, so a
queue fills only under an unbroken run of failing single-beat bursts. An event that finds its queue full is
dropped and passed on ``o_err_lost`` with its job, and nv_ctl adds it to ERR_DROPPED and to the job's error count,
as it does for a record that finds the error FIFO full.

``o_err_busy`` has the bit of a job set from the cycle after one of its events is raised until the cycle after
it leaves on ``o_err`` or ``o_err_lost``. nv_ctl holds the job's completion while the bit is set. An event is
raised in the cycle in which its read data or write response reaches the requester, or earlier for a dropped
burst, and nv_sao reports a picture's end no sooner than two cycles after its last write response, so the bit is
always set before nv_ctl can see the job finish.

Every event has class BUS, the job of the burst, zero slice and CTU addresses, and the detail byte below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - [1:0]
     - AXI response (0 for a dropped burst)
   * - [3:2]
     - kind: 0 read response, 1 write response, 2 write dropped
   * - [6:4]
     - port: 0 bs, 1 desc, 2 ps, 3 mf, 4 ref, 5 pic, 6 mfw, 7 psw
   * - [7]
     - 0

Buffer depths
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Buffer
     - Depth
     - Reason
   * - read request slice, per port
     - 2
     - a registered ready with no bubble between back-to-back requests
   * - outstanding queue, per class
     - credits
     - one entry per burst that the class may have in flight
   * - write request queue, per port
     - 2
     - a request may wait for its data while the next one arrives
   * - beat buffer, per port
     - 32
     - two bursts of 16 beats, so one can be sent while the next is filled
   * - bursts to send
     - 4
     - AW may run ahead of the W beats by a few bursts when W is slower
   * - outstanding bursts, per write port
     - 8
     - responses in flight, bounded so the queues of job and drop flag cannot overflow
   * - error event queue, per source
     - 4
     - absorbs events of consecutive bursts while another source is served

Reset
~~~~~

While ``i_rst_n`` is low every valid and ready output is low. Credits, queues and slices are reset, and the
buffers and the bounds RAM are not. The request ports accept a request in the first cycle after reset. Bounds
must be loaded again after a reset before a job writes.

Deadlock freedom
~~~~~~~~~~~~~~~~

Read data never waits, because every requester has reserved room for it, so one ID cannot block another on R. A
write is granted only with all of its beats in nv_axi, so W never waits for a requester, and B is always taken.
The one rule the requesters must keep is that a port's requests may lag its data by no more than its 32-beat
buffer: a requester must not hold a request back until data of a later burst has been accepted.

Status
~~~~~~

Built: the whole unit as described. Failing reads of the bs, desc and ref ports raise no BUS event, since
nv_bsdma and nv_inter record them, and the whole suite passes with that rule. At the top level, bus_data and
err_fifo_full of ``make test-top`` were run after the change and pass. Tested in ``dv/axi`` (``make test-axi``), with a memory model that returns
each ID in order with random 10 to 120 cycle latency, interleaves beats of different IDs and applies random
backpressure on AR, AW, W and R and B timing:

The read path and the write bounds have bounded proofs in ``make formal`` (``axi_read``, ``axi_write`` and
``axi_write_beats``, properties, sizes and depths in the test plan), and the same properties run as concurrent
assertions in the checkers nv_axi_rd_sva and nv_axi_wr_sva, which ``make test-axi`` and ``make test-top`` bind
into nv_axi_rd and nv_axi_wr.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - basic
     - every read beat against the memory pattern, in order per port and per reference ID, the credits of each
       ID, the AR and AW attributes with no 4 KB crossing, AW only after all beats of its burst were accepted,
       the final memory contents against the scoreboard, and the responses with their drop flags
   * - heavy_backpressure
     - the same with 60 % backpressure
   * - errors
     - SLVERR and DECERR pages on reads and writes. Error beats must be zeroed and flagged, and one BUS event
       with its job, port and kind must follow each failing ps or mf read, failing write or dropped burst, with
       none for failing bs, desc and ref reads. The test fails unless the bs, desc and ref ports, and the ps and
       mf ports together, met at least one error
   * - bounds
     - 40 % of bursts aimed outside the job windows: strobes cleared, memory outside the windows untouched
   * - ref_edges
     - after random traffic, directed picture-port writes at the edges of the reference-copy window of four job
       slots: the last beats inside it are written with no BUS event, and one beat past its end or before its start
       is dropped with exactly one BUS event
   * - event_storm
     - single-beat reads of the ps and mf ports and single-beat writes of every port on failing pages, the writes
       also outside every window, with no backpressure, so that events arrive faster than one a cycle. Every
       expected BUS event must be raised or passed on ``o_err_lost`` with its job and kind, and the test fails
       unless some were lost. In every test, each event on ``o_err`` or ``o_err_lost`` has its job's bit set on
       ``o_err_busy``, and no bit is left set once the traffic has drained
   * - bounds_forward
     - after random traffic, the bounds of three job slots are loaded again, with the luma window moved by 4 KB,
       while one burst inside only the new window and one inside only the old window pass the first write
       stage. Every beat must take the loaded bounds through the forwarding path, so the first burst is written
       and the second dropped with one BUS event, and the test counts the forwarded beats
   * - reset
     - three resets in mid-traffic, no valid or ready during reset, every request port ready in the first cycle
       after reset, traffic checked again afterwards
   * - random_state
     - basic from a random initial state of the DUT
   * - ram_model, ram_macros
     - the RAM wrappers (below) with the behavioural model and with the macro tiling
   * - macros_errors
     - the errors test with RAMs mapped to the macro models


The unit's own suite, built by dv/bin/coverage_run.py with the Verilator options of ``make coverage`` (tb_nv_axi
with and without the macros), reaches 148 of 149 branches (99.3 %) and 171 of 172 lines. The one miss is the
default arm of port_id, which three write ports never reach. Before the functions set a result and returned
once, Verilator counted none of their case arms, and the same suite gave 131 of 149.

Timing, by ``make synth`` (the synthesis estimate of the layout at the slow corner and 320 MHz, large build):
the unit's worst slack is -11 ps, on o_bs_rd_data, and o_psw_wr_rsp misses by 9 ps. Each is a register and
one inverter. The synthesis gives these ports about 110 to 120 ps of the cycle and the receiving unit the rest,
so no logic of the unit is left to remove. Holding the registers inverted, so that the flip-flops drive the
ports without the inverter, was tried and gained nothing, so it was taken back. Write data of the pic port
(i_pic_wr_data) reaches the beat buffer's macro pins 8 ps late with no logic on the way, while nv_sao's part
of that path has at least 277 ps to spare. The top level's buffer of o_m_axi_bready is 7 ps short while the
unit's part of that path (from i_rst_n) has at least 205 ps to spare. Every path between the unit's own
registers and RAMs has at least 2,222 ps to spare.

RAM wrappers
~~~~~~~~~~~~

``nv_ram_1p`` (one port, read when not writing) and ``nv_ram_1r1w`` (one read and one write port, a read of the
word being written is not allowed) have a read latency of one cycle and hold their output until the next read.
By default they are behavioural arrays. With ``NV_ASAP7_MACROS`` defined, an array above 4,096 bits is tiled onto
the ASAP7 platform's macros: ``fakeram7`` one-port RAMs (256x32, 64x256, 256x256, 2048x39, 128x64) for nv_ram_1p
and ``fakeregfile`` 1R1W register files (64x64, 32x46) for nv_ram_1r1w. The wrapper picks the macro that wastes
the fewest bits, then the one that needs fewer instances. fakeregfile_128x64 is not used, because its supply
straps lie so close to its edge pins that the router leaves spacing faults at every pin it reaches. The word is split over columns of macros and the
address over rows, and the read row is remembered for the output multiplexer. No macro has a usable write mask, so
whole words are written and the register files' mask is tied to all ones. The simulation models of the macros are
in ``rtl/common/macros`` with the file list ``macros.f``, written from the pin lists of the platform.
