nv_ctl
------

nv_ctl is the control unit of Northing-VDEC. It holds the AXI4-Lite registers, queues the host's jobs and hands
them to the front end in commit order, loads each job's buffer windows into nv_axi, completes jobs in commit order
through a 16-record completion FIFO, turns the units' error events into records in a 64-record error FIFO, runs the
per-CTU watchdog, the per-job cycle limit and the concealment control, and counts cycles, CTUs and bins. The
registers and record layouts are given in the register map document. This document describes how they are
produced.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Block
     - Contents
   * - nv_ctl_regs
     - AXI4-Lite slave, register file, interrupt, drop counter, performance counters
   * - nv_ctl_jobs
     - job queue, dispatch and bounds, job start and finish, job limit, completion records
   * - nv_ctl_recfifo
     - RAM FIFO with a prefetched head, used for the completion (16) and error (64) FIFOs
   * - nv_ctl_err
     - error manager: source queues, arbiter, record builder
   * - nv_ctl_sup
     - CTU watchdog and concealment control

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Direction
     - Use
   * - ``i_s_axil_*``, ``o_s_axil_*``
     - both
     - AXI4-Lite slave of the host
   * - ``o_irq``
     - out
     - interrupt, registered
   * - ``fe_job``
     - out
     - job records for nv_bsdma, valid/ready
   * - ``hdr_job``
     - out
     - the same records for nv_hdr, valid/ready
   * - ``o_bounds*``
     - out
     - buffer windows of a job slot for nv_axi, a pulse at dispatch
   * - ``o_kill*``
     - out
     - job limit expired while the job is in the front end, a pulse naming the job
   * - ``o_ctu_abort*``
     - out
     - CTU watchdog expired, a pulse naming the job in the front end
   * - ``i_progress*``, ``i_fe_held``
     - in
     - one pulse per CTU issued by nv_ctu and one at the picture's end, and the front-end hold
   * - ``conceal_query``, ``o_conceal_rsp*``
     - both
     - concealment questions of nv_ctu and their answers
   * - ``i_pic_info*``
     - in
     - picture information of nv_hdr, one or two pulses per job, of which the last is kept
   * - ``i_hdr_poc*``
     - in
     - the POC of a job's picture, as soon as its first slice segment header has derived it
   * - ``i_pic_done*``
     - in
     - the picture's last write response, from nv_sao
   * - ``o_job_done*``
     - out
     - the job completed, to nv_hdr
   * - ``i_cabac_busy``, ``i_cabac_bins``
     - in
     - activity of nv_cabac for the performance counters
   * - ``i_err_valid``, ``i_err``
     - in
     - one error port per source unit
   * - ``i_axi_err_lost*``
     - in
     - events that nv_axi could not queue, one bit per queue with the event's job, counted as dropped records
       and in their jobs' error counts
   * - ``i_axi_err_busy``
     - in
     - job slots with an event raised or queued in nv_axi

Register access
~~~~~~~~~~~~~~~

The slave holds one write address, one write data and one read address in registers, each with its own ready, so
the host may present AW and W in any order. A write is performed in the cycle after both have arrived, provided the
previous write response has been taken, and BVALID rises in the next cycle. A read is performed in the cycle after
its address arrived, provided the previous read data has been taken. It takes the addressed word of each register
group (control, job staging, context bases, completion head, error head, counters) into registers, the next cycle
selects the group, and RVALID rises in the cycle after that. The read mux is split this way to keep each stage to a
few levels of logic at 320 MHz. Reads and writes are independent. A read and a write performed in the same cycle
see the registers as they were before the write. The protection bits are ignored. Every ready, BVALID, RVALID
and ``o_irq`` are gated with ``i_rst_n``, so they are low from the moment reset is asserted, even between clock
edges, and the three readies are high in the first cycle after reset.

Jobs
~~~~

Queue and dispatch
^^^^^^^^^^^^^^^^^^

The 16 job slots form a ring in commit order, and ``job_start_t.job`` is the slot. A commit writes the staged
record and the context base of its stream into the record RAM at the tail slot and clears the slot's flags and
counts. A commit finds the queue full when 16 jobs are queued or running, and a completion whose record is built
in the same cycle frees its slot only from the next cycle, the cycle of its push.

While ENABLE is set and the front-end record is free, the next queued job is read from the RAM, its windows are
computed in two cycles (the buffer sizes, with their 16 x 16 products and the sum of the two reference-copy
planes, in the first, the 40-bit window ends in the second), and the bounds pulse and the front-end record appear
together. The windows are those of the register map: luma, chroma, reference copy (JOB_W11 to JOB_W14), motion
field and context area. The header record of a
job is loaded only after nv_bsdma has taken the front-end record. Clearing ENABLE stops further loads. A record
already presented stays valid. The context base handed out has its low 12 bits cleared.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Window
     - Range (``lo`` inclusive, ``hi`` exclusive)
   * - luma
     - luma base to luma base + pitch x largest height
   * - chroma
     - chroma base to chroma base + pitch x ceil(largest height / 2)
   * - motion field
     - motion-field base to base + 256 x ceil(largest width / 64) x ceil(largest height / 64)
   * - context area
     - context base to context base + 192 KB

The motion-field window allows 16 bytes per 16x16 block over whole 64x64 areas of the largest picture, so the
writer's row pitch must not exceed 4 x ceil(largest width / 64) entries of 16 bytes.

Start, finish and completion
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A job starts when nv_bsdma takes its front-end record. It has left the front end after a progress pulse with
``pic_end`` or after a ``pic_info`` with status NO_PICTURE or SKIPPED. It has finished after ``pic_done`` or
after such a ``pic_info``.

The oldest job completes when it has finished, the completion FIFO has room and no event of the job is in
flight. Its record is built from the
stored ``pic_info`` (zeros if none came), the slot's error and concealed-CTU counts and its start time, and is
pushed into the FIFO in the next cycle. ``o_job_done`` pulses with the push, and the slot is already free in that
cycle, because its record was taken when it was built, so a commit in the cycle of the push may reuse it. A job that
finished out of order waits behind the older ones, and a finished job waits while the FIFO is full.

An event is in flight from the cycle after it is raised in nv_axi, or after it reaches nv_ctl from another unit
or from nv_ctl's own watchdogs, until the cycle after it is added to its slot's count (see Error manager). Every
unit raises a job's events before it reports the job finished, so the record counts every event of the job and no
event reaches a slot after its record was built. An assertion checks the latter. A job-limit expiry is seen only
for a job that has not finished, and the job's completion also waits for the cycle in which the expiry is handed
to the error manager, so an expiry is either in the job's count or, when the job finished first, never raised.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Source
   * - status
     - ABORTED when the job limit expired, otherwise the ``pic_info`` status
   * - damaged
     - a concealed CTU or a BUS event (recorded or dropped) was counted, ``pic_info.uses_damaged_ref``, or a
       reference in ``pic_info.ref_jobs`` completed damaged
   * - POC and W2 to W5
     - ``pic_info`` of the job
   * - W3
     - ``pic_info.max_latency_increase_plus1`` as nv_hdr reports it
   * - error records
     - every error event of the job, recorded or dropped (saturating at 65,535)
   * - concealed CTUs
     - progress pulses of the job with ``concealed`` set (saturating)
   * - cycles
     - cycles from the start to the push of the record

Job limit
^^^^^^^^^

The limit is measured on an active-time counter that advances every cycle except those in which the oldest job
has finished and the completion FIFO is full, so waiting for completion room never counts. The start time of each
job is kept in a RAM, and one slot is checked per cycle in turn, so an expiry is seen about 20 cycles after it
happens at the latest. A started job that has not finished and whose active time reaches JOB_LIMIT (not 0) expires once:

* a WATCHDOG record (source 12, detail 2) is written, or counted as dropped when the error FIFO is full, and IRQ
  bit 4 is set,
* if it has not left the front end, ``o_kill`` names it and its completion status becomes ABORTED. nv_bsdma,
  nv_hdr and nv_ctu then end it, and it finishes through the usual ``pic_done`` or ``pic_info``,
* if it has left the front end, nothing else happens: the back end finishes it and it completes with the status
  that nv_hdr reported.

The kill followed the expiry by 3 to 13 cycles, and the record was written or counted by 14 to 34 cycles after it,
in the ``limit_queued``, ``limit_back`` and ``limit_full`` tests of ``make test-ctl``, which check the 20,000-cycle
bound of the interface specification and print these figures. No other job is named by the kill, so a job of
another stream queued behind the expired one runs unchanged.

JOB_LIMIT is read live, so a change applies to running jobs.

CTU watchdog
~~~~~~~~~~~~

The watchdog times the CTU that the front end is working on. A CTU starts at its slice's concealment query (the
first CTU of a slice) or at the previous CTU's progress pulse, and the watchdog counts its cycles while the job is
in the front end (started and not left) and ``i_fe_held`` is low. Parsing a job's headers before its first slice is
not counted, because no CTU is in work, and a front end stuck there is left to the job limit. The count restarts at
every progress pulse and query, when the oldest job in the front end changes and after an expiry. When the count
reaches CTU_LIMIT (not 0), ``o_ctu_abort`` names the oldest job in the front end, a WATCHDOG record (source 11,
detail 1, CTU address the next expected CTU) is written and IRQ bit 4 is set. A CTU expires once: after an expiry
the watchdog waits for the next progress pulse or front-end job before it can expire again, so the CTU that was
aborted may take as long as its concealment needs without further records.

``i_fe_held`` is high while the front end waits on a full output stream. Those cycles are never counted, so a
front end stopped behind a back end that holds finished pictures, while the host is slow to read completions,
does not abort a clean slice. The job then waits and decodes unchanged. The ``watchdog_held`` test covers this
case.

Back-end stage watchdogs belong to the back-end units and only record. An event of class WATCHDOG from nv_axi,
nv_mvd, nv_itq, nv_inter, nv_intra, nv_dbf or nv_sao sets IRQ bit 5 (FATAL), because such a stall means a memory
response was lost.

Concealment control
~~~~~~~~~~~~~~~~~~~

nv_ctl keeps the next expected CTU of the picture in the front end: one past the tile-scan address of the last
progress pulse, and 0 for a job with no pulse yet. A progress pulse with ``pic_end`` ends the picture.
``conceal_query`` is always ready and is answered one cycle later. A progress pulse in the cycle of the query is
taken into account.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Query
     - Answer
   * - ``pic_end``
     - conceal ``size_ctbs`` - expected
   * - ``next_ts`` at or after the expected CTU
     - conceal ``next_ts`` - expected (``next_ts`` is capped at ``size_ctbs``)
   * - ``next_ts`` before the expected CTU
     - ``skip_slice``, and a SLICE_ORDER record (source 13, detail 0) with the slice address ``next_ts`` and the
       CTU address the expected CTU

The addresses that nv_ctl writes into its own records are in tile scan, because progress and queries carry no
raster address. They equal raster addresses when tiles are off.

Error manager
~~~~~~~~~~~~~

Every source (the eleven unit ports and nv_ctl's CTU watchdog, job limit and concealment control) has a
two-entry queue. A FIFO of source masks, one entry for each cycle in which events arrived, keeps their arrival
order. One event is taken a cycle: the oldest, and among the events of one cycle the lowest-numbered source, so
records follow the order of the events and those of one cycle are in unit order. The FIFO holds 28 masks, one for
each event the source queues can hold, so it never fills. The record is built in the next cycle with the stream,
tag and POC of the event's job slot, and pushed into the error FIFO, or dropped and counted when the FIFO holds 64
records. An event that finds its source queue full is dropped and counted as well, and so is every event that
nv_axi could not queue (``i_axi_err_lost``). ERR_DROPPED adds every drop,
IRQ bit 2 is set for it, and IRQ bit 1 is set for every record pushed. Decoding never waits for the error
manager. The POC is 0 until ``i_hdr_poc`` or ``pic_info`` has come for the job. ``i_hdr_poc`` follows
slice_pic_order_cnt_lsb of the picture's first slice segment header, and ``pic_info``, once it has come, keeps
its POC against later ``i_hdr_poc`` pulses. The stream and tag are those of the slot when the
record is built, which is the event's own job, because the job cannot complete while its event is in flight.

Every event is added to its job's error count, whether it was recorded or dropped at the error FIFO, at its source
queue or in nv_axi. The record stage and the drops of one cycle are registered, the next stage sums them per
slot (at most 18), and nv_ctl_jobs adds the sums in the cycle after. Each source queue keeps the jobs of its
entries beside it, and a registered flag per slot is set while an event of that job is anywhere from the inputs to
the sums.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Source
     - Detail
     - Event
   * - 11
     - 1
     - CTU watchdog expiry
   * - 12
     - 2
     - job limit expiry
   * - 13
     - 0
     - slice segment before the next expected CTU

FIFOs
~~~~~

The completion and error FIFOs keep records in a 1R1W RAM and prefetch the oldest into a head register, which
the COMP_W and ERR_W registers read. A record pushed into an empty FIFO is in the head register from the third
cycle after the push, and the counts in STATUS include it from the cycle after the push. Any register read takes
longer than that from the host's side. A pop and a push in the same cycle both happen.

Buffer depths
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Buffer
     - Depth
     - Reason
   * - job records
     - 16
     - the job queue of the register map
   * - completion FIFO
     - 16
     - the register map
   * - error FIFO
     - 64
     - the register map
   * - error queue, per source
     - 2
     - a unit may raise events in two consecutive cycles while older events are served. An event beyond
       that is dropped and counted, never waited for.
   * - error arrival order
     - 28
     - one mask for each event the fourteen source queues can hold
   * - register write and read slots
     - 1 each
     - one register access of each kind is in flight at a time, which AXI4-Lite hosts expect

nv_ctl joins no command streams. Its only handshakes with the units are the job records, which wait only on their
consumers, and the concealment query, which is always ready, so nothing in nv_ctl can hold up a unit except an
empty job queue or a full completion FIFO, which are the host's to serve.

Interrupt and counters
~~~~~~~~~~~~~~~~~~~~~~

IRQ_STATUS collects the events named in the register map, and ``o_irq`` is registered from IRQ_STATUS and
IRQ_ENABLE. The performance counters add their increment to the low half each cycle, and the high half takes the
carry one cycle later. PERF_CYCLES counts cycles in which STATUS[4:0] is not 0, PERF_CTUS counts progress pulses
without ``pic_end``, PERF_BINS adds ``i_cabac_bins`` and PERF_CABAC_BUSY counts ``i_cabac_busy``.

STATUS[26] (busy) is set while a started job has not finished.

Reset
~~~~~

Every control register, flag, pointer and count is reset. The record, stamp, picture-information and FIFO RAMs
are not, and nothing reads a word of them that was not written since. After reset the staging registers, the
context bases and the counters are 0 and the limits hold their reset values.

Status
~~~~~~

Built: the whole unit as described. Tested in ``dv/ctl`` (``make test-ctl``). The testbench has its own model of
the register map, of the job records, windows and completion and error records, and its own unit models that take
records with random readiness.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - regs
     - reset value of every register, SLVERR and no effect for 21 unmapped words, read-back of every RW
       register, RO registers ignore writes, WO registers read 0, the HI latch of the counters, a partial strobe,
       a read meeting a write of the same register, pops of empty FIFOs
   * - first_access
     - a write and a read presented in the first cycle after reset, twice
   * - queue
     - 16 commits with ENABLE clear, refusal of the 17th (STATUS, IRQ bit 3, nothing dispatched), dispatch
       order, front-end and header records, bounds of every job, 16 completions
   * - completion
     - three rounds of six jobs with picture ends in random order, NO_PICTURE and SKIPPED jobs, every
       completion field, ``job_done`` order
   * - errors
     - 70 events into 64 places (order, contents, ERR_DROPPED 6, IRQ bits 1 and 2), all eleven sources in one
       cycle recorded in unit order, then one event behind that burst and two more in the next cycle (records in
       the order of the events), saturation and write of ERR_DROPPED, four events lost in nv_axi counted in
       ERR_DROPPED with IRQ bit 2, error counts in the completion records
   * - irq
     - ``o_irq`` against IRQ_ENABLE, W1C of single bits, FATAL from a back-end WATCHDOG event and not from
       nv_hdr, COMPLETION
   * - watchdog_held
     - completion FIFO full, two finished jobs waiting, the front-end job held for 3,000 cycles with CTU_LIMIT
       300 and JOB_LIMIT 2,000: no abort, kill, record or interrupt, and the job completes decoded. Then the same
       stall without the hold expires the watchdog with an abort of that job and a WATCHDOG record, once in
       1,000 further cycles for that CTU, and again for the next CTU after its progress pulse. A last job
       waits 900 cycles before its first slice without an expiry, and expires on the first CTU after the query.
   * - job_limit
     - expiry in the front end (kill, record, ABORTED), in the back end (record only, status as reported),
       next job unaffected
   * - limit_queued
     - expiry in the front end with a job of another stream queued behind it: kill and record within 20,000
       cycles of the expiry, the first job ABORTED with its concealed count, the second one complete and clean,
       with no kill, abort or record
   * - limit_back
     - expiry of a job that has left the front end while a job of another stream is in it: record within
       20,000 cycles, no kill or abort, the first job completes as decoded with one error, the second one clean
   * - limit_full
     - a job-limit expiry and then a CTU watchdog expiry while the error FIFO holds 64 records: kill and abort
       within 20,000 cycles, each record counted in ERR_DROPPED, IRQ bits 2 and 4 and ``o_irq``, the 64 earlier
       records unchanged, error counts in both completion records
   * - conceal
     - answers for a gap, a segment behind the expected CTU (SLICE_ORDER record), the picture's end and a new
       picture, concealed counts and the damaged flag
   * - perf
     - all four counters, the carry into the high half
   * - reset
     - reset in the middle of progress and error traffic, every register back at its reset value, then the
       completion test again
   * - traffic
     - 120 jobs committed while the host drains completions and error records, pictures ending out of order
       up to eight at a time, every record checked
   * - meet
     - a COMP_POP and an ERR_POP performed in the cycle of a push (the testbench aligns them with the DUT's
       internal timing and counts the meetings): both take effect and the records stay in order
   * - random_state
     - the completion test from a random initial state
   * - reset_between_edges
     - reset asserted between two clock edges while a write response and read data are held and IRQ bit 3 is
       pending and enabled: BVALID, RVALID, ``o_irq`` and every other valid and ready are low before the next
       edge
   * - late_events
     - a unit's event in the cycle of its job's ``pic_done``, and an event and a lost event of nv_axi that reach
       nv_ctl 40 cycles after their jobs' ``pic_done`` while ``i_axi_err_busy`` flags the jobs: no completion
       until the events are in, each counted in its own job's record, each record naming its own job
   * - bus_damage
     - a recorded BUS event of nv_inter, a BUS event lost in nv_axi and one dropped at a full source queue each
       mark their job damaged, in the record and on ``o_job_done_damaged``, while a syntax error does not
   * - error_poc
     - ERR_W2 is 0 before ``i_hdr_poc``, its POC after it (two jobs), the ``pic_info`` POC after that even
       when a later ``i_hdr_poc`` names another, and 0 again for a new job in the slot
   * - limit_end
     - 48 jobs with JOB_LIMIT 300 whose ``pic_done`` sweeps from 16 cycles before the limit to 78 after it: in
       every job the completion's error count equals the WATCHDOG records that name it (0 or 1)

Not tested in the unit suite: an expiry of the job limit for a job that nv_bsdma has not yet taken (it cannot
expire, as it has not started), commits with a stream number at or above NUM_STREAMS (their context base is 0),
and the small build's parameters, which are only linted.

The job queue and the error manager each have a bounded proof in ``make formal`` (``jobs`` and ``err_fifo``,
properties, sizes and depths in the test plan), and the same properties run as concurrent assertions in the
checkers nv_ctl_jobs_sva and nv_ctl_err_sva, which ``make test-ctl`` and ``make test-top`` bind into the unit.

Timing, by ``make synth`` (the synthesis estimate of the layout at the slow corner and 320 MHz, large build):
the unit's worst slack is -16 ps, on o_hdr_job_valid, and o_ctu_abort_valid and o_ctu_abort miss by 16 and
9 ps. Each is a register and one inverter. The synthesis gives these ports about 110 to 120 ps of the cycle and
the receiving unit the rest, so no logic of the unit is left to remove. Holding the registers inverted, so that
the flip-flops drive the ports without the inverter, made the worst slack 4 ps worse in a run on the same
design (a flip-flop driving the port is no faster, and the ports were given less time), so it was taken back.
nv_hdr, the receiver of o_hdr_job_valid, has no path with less than 13 ps to spare. The same sharing leaves the
top level's port buffers of o_s_axil_awready, o_s_axil_wready and o_s_axil_arready 7 ps short, while the
unit's own part of those paths (from i_rst_n) has 1,024 ps to spare. The input i_fe_held reaches the
held-cycle counter 0.9 ps late, and every path between the unit's own registers and RAMs has at least 492 ps
to spare. With the per-slot error sums and in-flight flags, ``make synth-unit SYNTH_UNIT=ctl`` (the unit alone,
same corner and clock) gives a worst slack of 395 ps, from the record RAM into ``chroma_bytes_r``, and no path
of the error path or the completion start is among its latest.
