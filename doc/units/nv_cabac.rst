nv_cabac
--------

nv_cabac is the arithmetic decoder of the entropy front end. It reads the slice data of the current NAL unit
from the data port of the RBSP ring and serves bin requests from nv_ctu and nv_resid. A request is presented
from the requester's registers and answered in the same cycle, so the requester can pick its next request with
the returned bins before the clock edge. The unit holds the engine state (ivlCurrRange and ivlOffset of
ITU-T H.265 clause 9.3.4.3), the 154 context variables in registers, and a small store for the WPP and
dependent-slice context sets.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Direction
     - Use
   * - ``i_dring``, ``o_dring_ctl``
     - in, out
     - data port of the RBSP ring: window, advance and done
   * - ``i_ctu_bin_req``, ``o_ctu_bin_rsp``
     - in, out
     - bin interface of nv_ctu
   * - ``i_resid_bin_req``, ``o_resid_bin_rsp``
     - in, out
     - bin interface of nv_resid
   * - ``i_held``
     - in
     - a requester waits on a full output stream (nv_ctu's ``o_held`` or nv_resid's ``o_held``)
   * - ``o_busy``
     - out
     - the engine is live and not held, two cycles late (registered)
   * - ``o_bins``
     - out
     - bins decoded, 0 to 4, one cycle after the cycle that decoded them (registered)

Every valid, ready, ack and ring control output is low while ``i_rst_n`` is low. The parameters of the module
header are not used, because nothing in the unit depends on the build.

Engines
~~~~~~~

The three engines of clause 9.3.4.3 sit side by side in ``nv_cabac_engine``, a combinational block that takes
the engine state, one context variable and the ring window, and returns the bins, the next state and the number
of window bits it consumed.

The regular engine looks up all four rLPS values of the context's pStateIdx and selects one with bits 7 and 6 of
ivlCurrRange, so the table read runs beside the range arithmetic. The LPS decision is one subtract and one
compare. Renormalization is a single step. After an LPS the shift is the number of leading zeros of rLPS in a
9-bit range, computed for every table entry at elaboration (1 to 6). After an MPS the shift is 1 when rMPS is
below 256 and 0 otherwise. The new offset is the shifted offset with the next window bits shifted in.

The bypass engine decodes up to four bins in one cycle with four chained compare-subtract steps, one window bit
each. In unary mode (``BIN_BYPASS_UNARY``) it stops after the first 0 and reports how many bins it decoded. The
terminate engine subtracts 2 from the range. A 1 ends the engine without renormalization, a 0 renormalizes by at
most one bit.

The regular-bin loop runs from the requester's context index register through the context multiplexer, the rLPS
table, the subtract and compare, renormalization and the requester's select into its request register. Context
variables live in flip-flops and are written at the edge that completes the bin, so the next request already
reads the updated state without a forwarding path.

Requests
~~~~~~~~

A request is held unchanged until ``ack``. At most one requester is valid in a cycle, and nv_cabac answers the
valid one. The window bits past ``avail`` are masked to zero before any engine sees them.

.. list-table::
   :header-rows: 1
   :widths: 18 27 55

   * - Operation
     - Completes when
     - Result
   * - ``BIN_REGULAR``
     - 6 bits in the window, or ``nal_end``
     - ``value[0]``, the context is updated
   * - ``BIN_BYPASS``
     - ``count`` bits (1 to 4), or ``nal_end``
     - ``count`` bins, the first in ``value[count-1]``
   * - ``BIN_BYPASS_UNARY``
     - ``count`` bits (1 to 4), or ``nal_end``
     - bins up to and including the first 0, ``rsp.count`` of them
   * - ``BIN_TERMINATE``
     - 1 bit, or ``nal_end``
     - ``value[0]``, and after a 1 the engine stops
   * - ``BIN_RAW``
     - ``count`` bits (1 to 16), or ``nal_end``
     - the bits, MSB first, right-aligned in ``value``
   * - ``BIN_ALIGN``
     - the bits to the next byte boundary
     - error when a skipped bit is 1
   * - ``BIN_INIT_ENGINE``
     - 9 bits, or ``nal_end``
     - ivlCurrRange = 510, ivlOffset from the window, error when ivlOffset is 510 or 511
   * - ``BIN_INIT_CTX``
     - 11 cycles
     - all contexts initialized for ``slice_qp`` and ``init_type``
   * - ``BIN_SAVE_WPP``, ``BIN_SAVE_DEP``
     - 11 cycles
     - the context set is copied to its store
   * - ``BIN_LOAD_WPP``, ``BIN_LOAD_DEP``
     - 12 cycles
     - the context set is copied from its store
   * - ``BIN_FINISH``
     - the rest of the NAL unit is checked
     - ``o_dring_ctl.done``, error when a bit other than 0 follows

A regular bin waits for 6 window bits, the most a renormalization can take, rather than for the bits it will
actually take, so the wait never depends on the decision. The ring serves 32 bits a cycle, and fewer only while
data is still arriving or at the end of the NAL unit, where ``nal_end`` releases the wait.

``init_type`` is initType of clause 9.3.2.2 (0 for I slices). ``slice_qp`` is SliceQpY as a 7-bit two's
complement value and is clipped to 0..51. Contexts that an initType has no value for are initialized from 154,
and no slice of that type reads them.

``BIN_FINISH`` scans the rest of the NAL unit 32 bits a cycle. After end_of_slice_segment_flag the stop bit has
already been read into ivlOffset, so rbsp_slice_segment_trailing_bits leaves only alignment zeros and
cabac_zero_words, all of which are 0 in the RBSP. The scan ends at the first 1 (error) or at the end of the NAL
unit, and the NAL unit is given back in the same cycle. nv_ctu also issues ``BIN_FINISH`` to drop the NAL unit of
an aborted slice, and then ignores the error.

Read position
~~~~~~~~~~~~~

The ring pointer always equals the read position of clause 9.3.4.3, because initialization advances it by 9 and
every renormalization by the bits it shifts in. After a terminate bin equal to 1 the last bit read is the final
bit of the encoder's flush, which is rbsp_stop_one_bit, alignment_bit_equal_to_one or the bit before
pcm_alignment_zero_bit. So ``BIN_ALIGN`` expects only zeros up to the byte boundary in all three cases, and
PCM samples and the next substream start at that boundary.

``rsp.bit_pos`` is the ring's ``bit_pos`` after the request. ``rsp.escaped_pos`` is that position in bytes plus
the ring's ``removed`` count at the start of the request. The two add a carry-select of the at most four byte
boundaries one advance can cross, so the late advance of a regular bin adds only a multiplexer. The escaped
position leaves out an emulation-prevention byte that lies inside the bits of the request itself. It is exact
after the ``BIN_ALIGN`` that follows a terminate bin, which is where nv_ctu checks entry points. That alignment
never leaves its byte, and the byte holds the final 1 of the flush, so no emulation-prevention byte can follow it.

Errors
~~~~~~

nv_cabac has no error port. ``rsp.error`` flags the request it completes, and for the operations that read no
bins ``value[3:0]`` gives the class as an ``err_class_e`` code.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Operation
     - Class in ``value[3:0]``
     - Condition
   * - ``BIN_INIT_ENGINE``
     - ``ERR_CABAC_OFFSET``
     - ivlOffset is 510 or 511, and the engine stays stopped
   * - ``BIN_INIT_ENGINE``, ``BIN_ALIGN``
     - ``ERR_TRUNCATED``
     - the NAL unit ends inside the read
   * - ``BIN_ALIGN``
     - ``ERR_SYNTAX_RANGE``
     - a skipped alignment bit is 1
   * - ``BIN_FINISH``
     - ``ERR_RBSP_LEFTOVER``
     - a bit other than 0 follows the end of the slice segment
   * - bins and ``BIN_RAW``
     - (always ``ERR_TRUNCATED``)
     - the NAL unit ends inside the read, and the missing bits read as 0

Context storage
~~~~~~~~~~~~~~~

The context set is 154 registers of 7 bits (pStateIdx and valMps), ordered by the ``CTX_*`` offsets of nv_pkg.
Initialization computes 14 contexts a cycle from the constant table ``INIT_VALUE`` of nv_cabac_pkg, which holds the
initValue of every context for the three initTypes, typed from tables 9-5 to 9-37 of the standard. The multiply of
clause 9.3.2.2 is 6 bits by 6 bits.

The WPP and dependent-slice sets share one single-port RAM (``nv_ram_1p``) of 22 words of 98 bits, 11 words for
each set. A save writes one word of 14 contexts a cycle, and a load reads one ahead and writes the registers in
the next cycle. A set is always saved in the current slice (WPP) or the previous slice segment (dependent slices)
before it is loaded, so no word is read before it is written.

nv_ctu sequences the standard's storage and synchronization with these requests. It issues ``BIN_SAVE_WPP`` after
the CTU that clause 9.3.2.2 names, and at the start of each CTU row either ``BIN_LOAD_WPP`` or, when the CTU above
and to the right is not available, ``BIN_INIT_CTX``. In a picture one CTU wide that CTU never exists, so every
row starts with ``BIN_INIT_CTX``. Tiles start with ``BIN_INIT_CTX``, dependent slice segments with
``BIN_LOAD_DEP``, and ``BIN_SAVE_DEP`` follows end_of_slice_segment_flag. Every substream, and the slice data
after PCM samples, starts with ``BIN_ALIGN`` and ``BIN_INIT_ENGINE``.

Busy and bins
~~~~~~~~~~~~~

The engine is live from the cycle after ``BIN_INIT_ENGINE`` until the cycle after a terminate bin equal to 1 or
``BIN_FINISH``. This covers every cycle from the first bin of a slice segment to its end_of_slice_segment_flag,
apart from the few cycles between substreams and around PCM samples. ``o_busy`` reports each live cycle two
cycles later, except a cycle without a request in which ``i_held`` is high, because the requester is then waiting
for room in an output stream. ``i_held`` is combinational in nv_ctu and nv_resid, so it is registered with the
live and request terms before they are combined, and ``o_busy`` lags ``o_bins`` by one cycle. The counters
read by software hold totals over a whole job, so the lag does not change the figure. ``o_bins`` counts regular, terminate
and bypass bins, not raw bits.

Assertions
~~~~~~~~~~

The module asserts that at most one requester is valid, that an unacknowledged request is held, that the engine
state of a live engine keeps 256 <= ivlCurrRange <= 510 and ivlOffset < ivlCurrRange, that a regular bin sees a
pStateIdx of at most 62, that no bin is requested from a stopped engine, that the advance never exceeds
``avail``, that the data port keeps the same NAL unit until it is given back, and that every regular bin's single-step renormalization equals the iterative loop of clause
9.3.4.3.3. The last is the property of the formal proof below, run in every simulation.

In simulation the module also counts the live cycles without a request (cycles with ``i_held`` high left out)
that pass where the bin interface changes from one requester to the other, and the idle live cycles in all. It
prints the totals at the end of the simulation. With ``+handoff_idle_max=N`` a change of requester that idles
longer than N cycles fails.

Verification
~~~~~~~~~~~~

The testbench (``dv/cabac``) contains its own CABAC encoder, written from clause 9.3.4 with its own copy of the
tables and with the initValue tables typed per syntax element. It encodes random bin traces, builds the NAL units
from the encoded bytes, and models the ring with random arrival of bytes, junk past ``avail`` and random gaps.
The requester model presents each request from a register and, for greater-1 chains, picks the next context from
the returned bin before the edge, as nv_ctu and nv_resid do. Every bin, count, error flag and error class is
compared, positions are compared where the encoder knows them (after terminate, alignment, raw reads and
initialization), all 154 contexts are compared after every initialization, save and load, and the engine
invariant is checked after every cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it covers
   * - ``basic``
     - one slice segment of regular, bypass, unary and terminate bins, ring always full
   * - ``mixed``
     - three segments with PCM samples, throttled ring, idle cycles and both requester ports
   * - ``wpp``
     - substreams with WPP save and load, dependent slice segments with their store
   * - ``wpp_one_ctu``
     - WPP in a picture one CTU wide, every row initialized, throttled ring
   * - ``init_table``
     - initialization for every initType and SliceQpY from -12 to 63, all contexts compared
   * - ``errors``
     - ivlOffset of 511, data after the trailing bits, a 1 in the PCM alignment, a NAL unit that ends inside a
       raw read
   * - ``offset_at_end``
     - ivlOffset of 510 read by a ``BIN_INIT_ENGINE`` whose 9 bits end exactly at the end of the NAL unit, after
       a 7-bit raw read: ``ERR_CABAC_OFFSET``, not ``ERR_TRUNCATED``. nv_ctu always aligns before the
       initialization, so only this unit test reaches a read that ends on the last bit
   * - ``long``
     - six segments of random kinds, substream counts and one-CTU-wide rows
   * - ``reset``
     - reset in mid-traffic, a new slice whose first request is presented during reset
   * - ``random_state``
     - ``long`` from a random initial state of every register of nv_cabac

The suite ``dv/cabac/model`` replays the reference model's bins of every clip of ``dv/tests/cases`` (test
``model``, one per clip, reading ``bins.txt`` and ``slices.txt`` of ``nv_model --dump``). The testbench encoder
writes the slice data from the model's bins, consecutive bypass bins go out in requests of up to four, and every
returned bin is compared with the model and ivlCurrRange with the model's value after each regular, bypass,
non-final terminate and initialization step. The dump has no record of the WPP and dependent-slice stores, so
the testbench places ``BIN_SAVE_WPP`` after the second CTU of each row, ``BIN_SAVE_DEP`` after each segment, and
a load wherever the model starts a row or a segment without a context initialization. The dumps must exist
first, so the suite runs after ``make top-model-refs`` as ``dv/bin/run_suite cabac/model build``, not in
``make test-cabac``. Each replay prints its worst CTU, from one end_of_slice_segment_flag to the next.

The proof in ``dv/formal/cabac`` (``run_proof``) shows with SymbiYosys by k-induction that the regular engine's
single-step decision and renormalization give the same range, offset, bin and bit count as the one-bit loop for
every legal state and window, and that the four-bin bypass equals four single bypass steps. The engine is
combinational, so the proof is unbounded.

Status
~~~~~~

Built: all three engines, every request of the bin interface, context initialization, the WPP and
dependent-slice stores, the trailing-bit check and the error reports. All tests listed above pass and the 62 model
replays pass, and the proof passes. The same-cycle bin loop misses 320 MHz by the synthesis estimate (see
the nv_ctu document for its figures). A data
port showing a job-end marker is not expected and stalls every request that reads the ring. Line and branch
coverage has not been measured.
