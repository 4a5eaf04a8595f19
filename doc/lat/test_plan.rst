Guzheng-LAT test plan
=====================

Guzheng-LAT is checked at the top level by one class-based testbench,
``tb_lat``, with a transaction-level reference model written from the
interface specification. Expected values come from the model, never from the
design. The testbench drives the fabric port, the APB completer, the record
stream and the trigger pair of ``gz_lat`` through plain classes (no UVM):

- an APB manager with back-to-back transfers;
- a port driver that issues CHI-like traffic on the request channel and both
  response channels in every cycle: reads with PROGRESS data beats and a
  final DONE, writes with a PROGRESS DBIDResp and a final Comp, retries,
  error responses, out-of-order responses, a request on an ID at the same
  edge as its final response, and responses one cycle after their request;
  valid is held with its payload until ready, and ready is random;
- faults on demand: orphans, duplicates, two finals to one ID at one edge,
  transactions that never answer until released (timeouts), and bursts of
  requests past the table size (untracked IDs);
- a record sink with random and stalled ready;
- a trigger responder with a random acknowledge delay and release.

A monitor samples every pin at every rising edge and steps the model once an
edge. The model keeps the table, the untracked set, the statistics and their
8-edge update point, the outstanding counts and their 3-edge point, the
histograms, sources, records, the event FIFO level and drop rule, the
trigger channel, ``IRQ_STATUS``, the run state, the shadow and active
configuration and the register file. Every APB transfer is checked against
it, whoever issued it.

Builds
------

.. list-table::
   :header-rows: 1

   * - File list
     - ``IdW``
     - ``Slots``
     - Used for
   * - ``dv/lat/tb/tb_lat.f``
     - 12
     - 256
     - every test
   * - ``dv/lat/tb/tb_lat_small.f``
     - 4
     - 64
     - ID collisions and short scanner passes
   * - ``dv/lat/tb/tb_lat_narrow.f``
     - 7
     - 64
     - a full table with a live untracked set

With ``IdW`` 4 there are fewer IDs than slots, so the small build can never
fill its table, and the full-table tests run on the default and narrow
builds.

Checks
------

The monitor and the model compare:

- every APB read, in the cycle of its access phase, against the model
  (statistics, counters, ``OUTSTANDING``, ``OUT_HWM``, ``STATUS``,
  ``IRQ_STATUS``, ``ERROR``, ``TIMESTAMP``, the holding register, the
  configuration words and the fixed words), with the wait state of a
  ``HIST`` read and none elsewhere, and ``pslverr_o`` on unlisted words and
  on writes to read-only words;
- every ``HIST`` read against a range: at least the completions whose
  handshake edge is 16 or more cycles before the setup phase, at most all
  counted completions;
- every record, from the stream or from ``EVT_POP``, field by field and in
  order of timestamp and channel;
- ``trig_o`` on every cycle: it rises exactly 8 edges after an armed
  handshake with a trigger-enabled source when the channel was free, holds
  until an edge with ``trig_ack_i`` high, and a fire on a busy channel counts
  in ``TRIG_MERGED``;
- ``irq_o`` on every cycle where the model knows ``IRQ_STATUS``;
- outputs low in reset, and the record stream held until its beat
  (assertions in ``tb_lat``).

The invariants are checked at every checkpoint: the outstanding count equals
allocations minus retirements minus takeovers, an ID is in at most one slot
or the untracked set, and, armed from a CLEAR with an empty table, per class
``COMPL`` + ``RETRIES`` + ``ABANDONED`` + ``OUTSTANDING`` = ``REQUESTS`` on
the values read from the design. Every expected record must have been seen
once the FIFO is drained, and no record may come without a source.

A checkpoint stops the port for 24 cycles, drains the FIFO, reads every
statistic, counter and ``OUTSTANDING``/``OUT_HWM`` word, optionally all 256
bins, and runs the invariants.

Timeouts
~~~~~~~~

The specification leaves the scanner's position free within its bound, so
the model does not predict timeouts. It checks each timeout record when it is
seen: the slot held a live transaction at the compare's timestamp that was
not retired or replaced at the compare's edge (it may be retired before the
record is written, because the decision edge is internal), the
record's ID, class, opcode and age match it, its age is above the active
``TIMEOUT``, the compare was armed, the transaction was not reported before,
and the compare came at most ``Slots`` cycles after the first cycle with its
age above ``TIMEOUT`` (two passes below 16). The timeout is then fed to the
model: ``TIMEOUTS``, ``IRQ_STATUS`` bit 6, and the trigger, where a rise that
the handshakes do not explain is held until its timeout record arrives.

At a checkpoint, every transaction that was armed from its threshold to the
end of its bound and lived past it must have been reported. While a timeout
could still be in flight, the words that depend on it (``TIMEOUTS``,
``EVT_DROPS``, ``TRIG_MERGED``, ``STATUS.evt_level``, ``IRQ_STATUS`` bits 6,
10 and 11, ``irq_o``) are not compared.

Slot reads
~~~~~~~~~~

A slot read must complete within ``Slots`` + 8 cycles of its command. With
``SLOT_INFO.changed`` clear the result must match one owner of the slot
between the command and done (or an empty slot), with an age between the
two; with it set there must have been an allocation, takeover or retirement
of the slot in that time.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_smoke``
     - end-to-end path with a fixed class map
   * - ``top_regs``
     - reset value of every listed word, ``pslverr_o`` on every unlisted
       word and on writes to read-only words, ``pstrb_i``, the holding
       register, ``RW1C`` words, refused commands and ``pop_empty``
   * - ``top_reset_first``
     - an APB read and write whose access phase is the first cycle after
       reset, and a request at the edge that ends it, which is tracked
   * - ``top_random_s*``
     - random traffic and configuration with low-rate faults, timeouts, CLEAR
       and slot reads under traffic
   * - ``top_both_channels``
     - a response on both channels and a request every cycle
   * - ``top_fast_reuse``
     - a new request on an ID at the edge of its final response, and
       responses one cycle after their requests
   * - ``top_out_of_order``
     - long, spread latencies with most slots busy
   * - ``top_settle``
     - a small ``SETTLE``, stale responses inside it and orphans after it,
       across resets under traffic
   * - ``top_duplicates``
     - duplicate requests and takeovers, per-class ``ABANDONED``
   * - ``top_errors_retries``
     - ERROR and RETRY finals, ``ERRORS`` and ``RETRIES``
   * - ``top_timeouts``, ``top_timeouts_small``
     - missing responses, ``TIMEOUT`` of 16 and more and below 16, the
       bound and the once rule, late completions of reported transactions
   * - ``top_full_table``
     - bursts of requests past the table size, untracked IDs, unmatched
       finals and duplicates of untracked IDs
   * - ``top_backpressure``
     - a stalled record stream, a full FIFO and the drop rule
   * - ``top_evt_pop``
     - records drained by ``EVT_POP`` under traffic
   * - ``top_slot_reads``
     - slot reads under traffic, the bound and the changed bit
   * - ``top_clear_traffic``
     - CLEAR under traffic with updates in flight
   * - ``top_halt_traffic``
     - ``halt_i`` under traffic and re-arming from HALTED
   * - ``top_arm_disarm``
     - DISARM and ARM under traffic, with class map changes between
   * - ``top_reset_traffic``
     - reset under traffic; earlier transactions come back stale
   * - ``top_throughput``
     - all slots busy, then for 10,000 cycles one request and two finals
       every cycle, every latency, count and bin exact
   * - ``top_trigger``
     - orphans at spacings of 1 to 40 cycles, every fire counted at 8 edges
   * - ``top_trigger_exact``
     - trigger fires and merges under random traffic
   * - ``top_clear_inflight``
     - CLEAR while merged fires and dropped records of earlier handshakes
       are in flight, so that neither reaches ``TRIG_MERGED`` or
       ``EVT_DROPS``
   * - ``top_review_l1``
     - a full table with a final and a new request at one edge, on either
       channel, two finals and a request (lowest slot), RETRY and ERROR
   * - ``top_review_l2``
     - the untracked set against PROGRESS, orphans, ``SETTLE``, and the
       meeting rules of untracked IDs
   * - ``top_review_l3``
     - outstanding counts and ``OUT_HWM`` across DISARMED, ARMED, HALTED and
       CLEAR, and the limit source once per crossing
   * - ``top_review_l4``
     - a slot retired and reallocated twice around the compare of an
       overdue owner, at offsets of -2 to 11 cycles from the compare
   * - ``top_review_l5``
     - bin reads and CLEAR with two completions every cycle
   * - ``top_review_l6``
     - slot reads under traffic within ``Slots`` + 8 cycles
   * - ``top_review_l7``
     - up to four records at one edge, then a full FIFO
   * - ``top_review_l8``
     - takeovers while both response channels are busy, with the class of
       the old transaction
   * - ``top_review_l9``
     - two finals to one ID at one edge, every pair of kinds, inside and
       after the settle window, with and without a request on that ID
   * - ``top_model_progress_with_final``
     - ``rsp0`` DONE and ``rsp1`` PROGRESS to one ID at one edge, 4 cycles
       after the request. The completion has latency 4, and the PROGRESS is
       an orphan with one ``rsp1`` record and a fire at the 8th edge, or
       stale inside the settle window after a reset
   * - ``top_model_scan_write_edge``
     - a transaction with ``TIMEOUT`` 16 that times out and retires, and a
       new one in its slot at each phase of the scanner's pass, completed 10
       cycles later. Only the first times out, and the latency is exactly 10
       (default and small builds)
   * - ``top_model_slot_read_command_edge``
     - a takeover of slot 0 from 4 edges before to the edge that completes a
       SLOT_READ of it, at each phase of the scanner's pass. The read is done
       within ``Slots`` + 8 cycles, with changed set or a result of one
       owner (small build)
   * - ``top_model_untracked_back_to_back``
     - a full table, a request on one ID at two edges in a row and then its
       final, and an untracked request answered one cycle later, with their
       counters and records (default and narrow builds)
   * - ``top_model_response_next_cycle``
     - finals on both channels one cycle after the request, then a final on
       ``rsp1`` alone. Both completions have latency 1, and the ``rsp1``
       final of the pair is an orphan
   * - ``top_model_reuse_same_edge``
     - a full table with a final and a request for a new ID at one edge, and
       the new transaction's final 1 to 12 cycles later or after a slot read.
       Its records show the freed slot, and both latencies are exact
       (default and narrow builds)
   * - ``top_cover_halt_disarm``
     - DISARM with ``halt_i`` high at the edge that ends its access phase,
       from ARMED and from HALTED, and halts left by ARM and by DISARM
   * - ``top_cover_four_records``
     - every completion slow, many duplicates and hung transactions of
       ``TIMEOUT`` 16, so that timeout records meet the three handshake
       records of their edge
   * - ``top_cover_write_arm``
     - a class word or class map word written in the transfer just before
       each ARM, under traffic, so that the ARM loads a shadow value written
       two edges earlier

The throughput test keeps the table full with one final that retires a
transaction each cycle, whose slot the request of the same edge takes. The
second final of each cycle belongs to a transaction issued before the
block's reset and counts as stale, because a full table cannot lose two
transactions a cycle to one request.

The ``top_model_*`` tests take the cases of Decisions and findings, in
Protocol models of the interface specification, to the top level.
Their cycles are scripted edge by edge, and the SLOT_READ test drives the
APB write and the request from one thread, so that the command edge and the
request cannot slip against each other. Besides the model's checks, each
test logs the handshakes, records and ``trig_o`` rises from the pins and
compares them, and the counters it reads, with values fixed in the test.

Cover points
------------

The model counts named cover points, printed at the end of every test; a
test fails if a point it names as required was never hit.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
   * - Requests
     - ``req_alloc``, ``req_takeover``, ``req_untracked_duplicate``,
       ``req_full``, ``req_full_duplicate``, ``req_full_same_edge_free``,
       ``req_reuse_same_edge``
   * - Responses
     - ``rsp_progress_hit``, ``rsp_done``, ``rsp_error``, ``rsp_retry``,
       ``rsp_next_cycle``, ``rsp_untracked_progress``, ``rsp_unmatched``,
       ``rsp_stale``, ``rsp_orphan``, ``rsp_double_final``,
       ``rsp_two_finals_one_edge``
   * - Sources
     - ``src_slow``, ``src_limit``, ``timeout_record``, ``timeout_small``
   * - Records
     - ``records_three_one_edge``, ``records_four_one_edge``,
       ``evt_fifo_full``, ``evt_drop``, ``evt_pop``
   * - Trigger
     - ``trig_fire``, ``trig_merge``, ``trig_timeout_fire``,
       ``trig_timeout_merge``, ``trig_timeout_joined``
   * - Statistics
     - ``hwm_rise``, ``clear``, ``clear_with_updates_in_flight``,
       ``hist_read_in_window``, ``invariant_class_sum``,
       ``trig_merge_after_clear``, ``evt_drop_after_clear``
   * - Run control
     - ``arm``, ``arm_from_halted``, ``arm_with_handshake``, ``disarm``,
       ``halt``, ``halt_and_disarm``, ``cmd_refused``, ``cmd_pop_empty``
   * - Slot reads
     - ``slot_read_valid``, ``slot_read_empty``, ``slot_read_changed``
   * - APB and reset
     - ``apb_slverr``, ``apb_partial_strobe``, ``apb_first_cycle``,
       ``reset``, ``reset_mid_traffic``

Coverage
--------

``make lat-coverage`` builds every Verilator testbench of
``dv/lat/tests/tests.txt`` with line and cover-point coverage, runs its
Verilator rows and merges the results with ``verilator_coverage``. Lines and
branches are counted in the files of ``rtl/lat/gz_lat.f`` only. The report,
``build/lat-coverage/report.txt``, gives them per file with the RTL cover
points, the points of Cover points and every uncovered line. The test-plan
points are summed over the ``cover:`` lines that the model prints at the end
of every top-level test.

The run fails below 90% of lines or of branches, on an RTL cover point or a
test-plan point that was never hit, on a cover line that cannot be parsed or
a top-level test that prints none, on a failed test that is not a known
issue, on a test that wrote no data, and when a source changed during the
run.

The last ``make lat-coverage`` measured 99.3% of lines (1,219 of 1,227) and
100% of branches (278 of 278). Every RTL cover point was hit, and so was
each of the 55 test-plan points, over 107 Verilator runs. From an empty
build folder the run took 302 s with ``JOBS=4`` on a shared machine.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - What is missed
   * - ``gz_lat_stats.sv``
     - 97.2%
     - 100%
     - eight lines, the case arms of ``sum_add``, ``pick_sum`` and
       ``pick_one``. Each arm ends in ``return``, and Verilator 5.052 shows
       no hits on such an arm. In a small module whose three-arm function was
       called eight times, every arm read zero, although the sum it returned
       needs all three. They are left in as misses
   * - every other file
     - 100%
     - 100%
     -

``dv/lat/coverage/exclusions.txt`` holds one point, with its reason:

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - ``gz_lat_regs_cfg.sv`` line 113, the default arm of the class field
       decode
     - offsets 0x14 to 0x1C of a class block are unlisted, so the register
       file answers them with ``pslverr_o`` and never passes the write on

Counter saturation
~~~~~~~~~~~~~~~~~~

A counter of 32 bits or more cannot be filled in simulation, so the unit
testbenches preset it a few counts below its top, in the unit and in the
testbench model, between edges with the pipeline empty. Traffic then carries it
over the top, and the model compares it at every edge:

- ``stats_saturate_counters``: the completion, latency sum, error, retry,
  abandoned and request counts of every class and of the total, and the six
  block counters;
- ``trig_saturate``: ``EVT_DROPS`` and ``TRIG_MERGED``, with four records a
  cycle into a stopped stream and the acknowledge held off;
- ``hist_saturate`` and ``stats_saturate``: a bin and the sum of the two
  channels' bins.

The preset is a hierarchical assignment to the unit's registers, which the
simulator reports as a second writer of those registers. The top level never
reaches a saturated counter.

Formal proofs
-------------

``make lat-formal`` runs every SymbiYosys file of ``dv/lat/formal`` and then
every harness in the simulator. It is part of ``make ci``.

Table and scanner
~~~~~~~~~~~~~~~~~

We prove four properties of the outstanding table and the age scanner with
SymbiYosys. Each proof has a harness in ``dv/lat/formal`` that drives the
units from the free inputs ``free_i`` and keeps the shadow state the
properties need. The harness states every property twice: as an immediate
assertion for the prover and as a concurrent assertion that the simulator
runs from random stimulus under ``tb_formal`` (two seeds of 20,000 cycles,
with resets in mid-traffic). Beside each proof a cover run from reset shows
that the cases the properties are about are reached.

All proofs run at ``Slots`` 64, the smallest size the RTL accepts (every unit
refuses fewer than 64 slots at elaboration). ``AddrW`` is 1, because no
property reads an address. Every proof is k-induction and unbounded; the
table proofs use Bitwuzla and the others Yices.

.. list-table::
   :header-rows: 1

   * - Proof
     - Units and size
     - Induction length
     - Properties
   * - ``table:prove``
     - ``gz_lat_table`` with its untracked set, ``IdW`` 7, payload RAMs
       left out (they feed only the results)
     - 2
     - an ID is in at most one valid slot and never in a slot and the
       untracked set at once; a slot is allocated only when it is invalid or
       retired at the same edge; a takeover goes only to the slot of the
       request's own ID; an allocated slot holds the request's ID after the
       edge; each hit vector and the allocation hold at most one slot
   * - ``table:events``
     - as ``table:prove``
     - 2
     - the slot events name exactly the slots allocated, taken over or
       retired at the edge before, a retirement names a valid slot, and the
       two retirements of an edge never name one slot
   * - ``scan``
     - ``gz_lat_scan`` with a model of the table, payload copy cut (every
       age is possible)
     - 10
     - a timeout goes only to the owner its compare read, valid and not
       reported, and never when the slot was allocated, taken over or retired
       from the edge before the compare's read up to the edge that lands its
       marks; a reported or old mark lands only from such a compare; an
       owner times out at most once
   * - ``scan_read``
     - ``gz_lat_scan``, payload copy cut
     - 2
     - the scanner's done strobe of a SLOT_READ, which sets
       ``SLOT_STATUS.done``, ends at most ``Slots`` + 8 cycles after the
       command edge; busy holds until then and clears after it, and no done
       comes without a read

.. list-table::
   :header-rows: 1

   * - Task
     - Time
     - Reached (cover run)
     - Simulator run, seed 1
   * - ``table:prove``, ``table:events``, ``table:reach``
     - 31 s, 8 s, 55 s
     - takeover and slot reuse at step 4, full table at 67, untracked
       duplicate and untracked final response at 68 (depth 70)
     - 1,333 full requests, 689 untracked duplicates, 4,704 takeovers
   * - ``scan:prove``, ``scan:reach``
     - 6 s, 5 s
     - cancelled timeout at step 4, withdrawn mark and old mark at 7,
       dropped confirm at 8, timeout and timeout of a slot retired after its
       marks at 12 (depth 16)
     - 2,931 timeouts, 114 cancelled, 18 old marks
   * - ``scan_read:prove``, ``scan_read:reach``
     - 2 s, 12 s
     - done with changed set, and done after the longest wait of ``Slots`` +
       2 cycles at step 68 (depth 72)
     - 349 slot reads, the slowest 66 cycles to done

The times were measured with the formal runner of ``make lat-formal``
(three jobs on a shared machine) and vary with its load.

Table
^^^^^

``IdW`` 7 gives twice as many IDs as slots, so the table can fill and the
untracked set is live. With 64 or fewer IDs a request always finds its own
slot or a free one, and the untracked half of the property would be empty.

The proof picks two slots from input bits that are held after the first
step, and checks the properties on that pair, which covers every pair. The
induction needs three helper invariants, proved with the properties: the
corrected hit vectors of the decide stage equal a lookup of the table as it
stands, the corrected untracked bits equal the set, and the ID matches within
a group are current between valid handshakes. With Yices the induction did
not finish in 15 minutes, and a PDR run and a k-induction run over all pairs
at once were stopped unfinished after 15 and 12 minutes.

Note that an undriven harness signal is a constant to the proof front end,
not a free input. A first version left the picked slots undriven, and its
proof covered slot 0 only.

The ``table:events`` task states the contract the scanner proof relies on. It
takes the results of ``table:prove`` as assumptions: the hit vectors are
current and hold at most one slot, and so does the allocation.

Scanner
^^^^^^^

The scanner proof replaces the table by its contract: at each edge up to two
retirements of valid slots and one allocation or takeover of any slot,
announced on the slot events a cycle later with the new payload, and the
scanner's marks dropped on a slot with an event at their edge. Slot choice
and ID matching are left to the table proof, so the model allows more
orders than the table can produce. ``table:events`` proves the slot events
of the contract. That the table drops the scanner's marks on a slot with an
event at the same edge, and writes the payload with the allocation, was read
in the RTL and is not proved. The shadow follows each compare from its
payload read to ``tmo_o`` (eight edges) and records every event on its slot.
The helper invariants are the scan order of every shadow stage and that an
owner told of a timeout keeps its reported mark. An earlier PDR run with the
real table in place of the model was stopped unfinished after 15 minutes.

Slot read
^^^^^^^^^

The proof drives the scanner's command port, and the register file is not in
the proof. The simulator run issues the commands over APB through
``gz_lat_regs`` and also checks ``SLOT_STATUS`` and ``IRQ_STATUS.slot_done``
there, so the register part of the bound is covered by simulation only. The
induction holds the wait below the distance from the scan index to the read's
slot, plus the two edges from the pick to done.

Event FIFO, trigger and HIST reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each proof is a SymbiYosys file in ``dv/lat/formal`` with a harness
``fv_<name>.sv``. The harness drives the unit from the free input ``free_i``
and states its properties twice: as immediate assertions under ``FORMAL`` for
the prover, and as concurrent assertions that the simulator checks under the
random-input testbench ``dv/formal/tb_formal.sv``, which gz_ela's harnesses
also run under (20,000 cycles, two seeds, a reset pulse about every 4,096
cycles). ``make lat-formal`` runs every proof and then
every harness in the simulator. A failed proof fails the target unless it is
listed in ``known_issues.txt``, and one that errs, stays undecided or runs
past ten minutes always fails it.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Engine
     - Depth
     - Time
     - Simulator twin
   * - ``trig``
     - ``gz_lat_trig`` with its event FIFO, package sizes
     - ``abc pdr``
     - unbounded
     - 13 to 50 s
     - ``fv_trig`` under ``tb_formal``
   * - ``hist``
     - ``gz_lat_regs`` (``IdW`` 1, ``AddrW`` 1, ``Slots`` 64) and
       ``gz_lat_stats`` (``Slots`` 64), RAM macros cut
     - ``abc pdr``
     - unbounded
     - 14 to 42 s
     - ``fv_hist`` under ``tb_formal``
   * - ``evfifo:control``
     - ``gz_lat_evfifo``, 256 records in four banks of 64 by 128 bits
     - ``smtbmc yices``, k-induction of depth 2
     - unbounded
     - 5 to 14 s
     - ``fv_evfifo`` under ``tb_formal``
   * - ``evfifo:stored0`` to ``stored31``
     - as ``evfifo:control``, eight bank positions each
     - ``smtbmc yices``, k-induction of depth 2
     - unbounded
     - 20 to 40 s each
     - ``fv_evfifo`` under ``tb_formal``
   * - ``evfifo:marks``
     - as ``evfifo:control``
     - ``smtbmc yices``, k-induction of depth 2
     - unbounded
     - 193 to 293 s
     - ``fv_evfifo`` under ``tb_formal``

The times were measured by ``make lat-formal`` (with ``JOBS`` 2 and 3) and by
single runs of the same files on a shared machine, so they vary with its
load. With ``JOBS`` 2 the whole target took about 11 minutes, and with
``JOBS`` 3, together with the table and scanner proofs, about 10 minutes,
most of it in the event FIFO tasks.

Trigger
^^^^^^^

The harness gives the unit table results, slow, limit and timeout flags at
their own stages and keeps its own model of the sources and the fire. The
proof shows:

- ``trig_o`` rises exactly when a fire meets a free channel, stays high until
  an edge with ``trig_ack_i`` high and falls at that edge, and never rises
  while ``trig_ack_i`` is high;
- a fire on a busy channel is a merge, and only then;
- ``IRQ_STATUS`` source bits are the sources raised at that edge;
- ``TRIG_MERGED`` counts one per merge and ``EVT_DROPS`` counts every dropped
  record, both saturating, and a CLEAR at any edge from the handshake edge to
  the counting edge keeps the count out.

At the unit level the fire timing is relative to the table result: a result
that arrives at stage 4 (``StgResult``) fires at the edge that loads stage 8
(``StgTrig``), and slow, limit and timeout join it at stage 6 (``StgSrc``).
The four edges before the result belong to the port and the table and are not
part of this proof.

HIST reads
^^^^^^^^^^

The harness is an APB manager that reads and writes any address, three in
four of them in HIST, with transfers back to back, while completions on both
channels keep the histograms counting. The proof shows that a HIST read has
exactly one wait state, every other transfer has none, the bin read goes to
the histograms in the setup cycle with the transfer's own index, and the read
returns the saturated sum of the two channels' words for that read without
``pslverr_o``.

The properties compare the returned word with the histogram units' own read
outputs, so the count RAMs are cut out of the proof and their read data are
free.

Not covered: transfers whose setup cycle falls in reset (the manager is reset
with the block), and the rule that a read includes every completion at least
16 cycles before its setup phase, which needs a model of the bin counts.

Event FIFO
^^^^^^^^^^

The harness writes up to four records at every edge and drains the FIFO by the
stream and by EVT_POP, with the register file's rules for EVT_POP (stream
off, no record presented, not empty, and at most one pop in two cycles). Two
records are marked by free inputs when they are written, and a reference model
of positions follows them. Loss, duplication and reorder each put a wrong mark
on a record that leaves, and a drop outside the rule breaks the level or the
drop count. The checks are:

- ``evt_level_o`` equals the model's level, which takes the first
  256 - ``L`` records of an edge and drops the rest, whatever the pops and
  stream beats at that edge;
- ``wr_drops_o`` counts the dropped records of the edge;
- a record presented on the stream is the oldest and carries the marks of
  that position, and it holds until taken;
- an EVT_POP clears ``evt_valid_o``, and the record reaches ``evt_data_o``
  with the oldest position's marks one cycle later.

The ``control`` task proves the level, the drop count, the stream hold and the
EVT_POP clear, together with invariants that tie the unit's pointers and
stream registers to the model. The marks need invariants on the bank contents:
every held position of the bank RAMs, the stream registers and the read port
carries the marks of its position. As one claim this did not close:
k-induction with yices was stopped after 13 minutes, with boolector after 9,
and PDR after 15, all without an answer. So it is split. Each ``stored`` task
proves the claim for eight bank positions, which is inductive on its own with
the control invariants and the marked positions. The ``marks`` task assumes it
for every position and proves the properties and the invariants of the stream
registers and the read port. The 34 tasks take about 19 minutes of processor
time.

In the simulator twin the FIFO is full in about 3,600 of 20,000 cycles, wraps
27 times, and drops, pops and streams marked records. We counted these once,
for seed 1, with counters added to a copy of the harness.

The bank RAMs are modelled in full through the macro models in every task.
The script maps them to flops, so that the harness can read single words.

Readings of the specification
-----------------------------

Where the specification leaves a choice, the model takes these readings:

- A timeout is killed by a CLEAR at or after the edge that ends its
  compare's cycle, as a handshake is by a CLEAR at or after its edge.
- A transaction that lives more than 8 cycles past the end of its bound
  must have been reported; one retired sooner may or may not be.
- The active ``TIMEOUT`` of a compare is the one held in its cycle.
- A handshake less than 8 cycles before an ARM may be judged under either
  configuration, so the tests never change the shadow registers between a
  HALT and the ARM that follows it while armed handshakes are in flight.

Runs that fail on the design as it stands are listed, each with its reason,
in ``dv/lat/tests/known_issues.txt``. ``make lat-test`` runs every row of
``dv/lat/tests/tests.txt``, and ``TEST_ARGS="--only top_"`` selects the
top-level tests.

Mutants
-------

``dv/lat/mutants/table.csv`` holds 30 deliberate one-line faults in the
units of gz_lat, and ``make lat-mutants`` runs each against the test named
in its row. The first run left nine survivors, closed as follows.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Outcome
   * - m01
     - a record from the banks goes behind an empty stream output
     - killed by ``trig_stream`` (``a_skid_behind_out``). ``trig_full``
       never enables the stream.
   * - m06
     - the stream output takes bank data without a fetch
     - killed by ``trig_stream``, which compares every record on the
       stream.
   * - m03
     - an APB transfer completes while ``pready_o`` is low
     - killed by ``regs_unit`` through the register file assertion
       ``a_prdata_idle_zero``: in the wait state of a ``HIST`` read the
       fault drives the bin data onto ``prdata_o``.
   * - m28
     - ``prdata_o`` all ones outside a completing read
     - killed by ``regs_unit`` through ``a_prdata_idle_zero``.
   * - m19
     - the ``rsp0`` slot event carries all ones without valid
     - killed by ``table_random_s1``. The table testbench now compares each
       slot event whole, so an event without valid must carry slot zero, as
       the table drives it.
   * - m04
     - ``count_upd`` defaults to all ones
     - equivalent, because every field is assigned after the default.
   * - m05
     - ``LAT_MAX`` is also written when the latency equals it
     - equivalent, because the value written is the one held.
   * - m11
     - ``write_slot_q`` resets to all ones
     - equivalent. The address differs only in the first cycle after reset,
       while ``write_q`` is low, and the RAM ignores it then.
   * - m30
     - a request counts as taken without valid
     - equivalent, because ``taken`` is read only with ``live``, which
       holds valid.

The two assertions added to the register file, ``a_prdata_idle_zero`` and
``a_pslverr_on_done``, state that ``prdata_o`` and ``pslverr_o`` are zero
outside the cycle that completes a transfer, which the register file
already drives. The design's function is unchanged.

``python3 dv/mutants/prove.py --block lat ID`` runs a row's proof from
``dv/lat/mutants/ID/``. It reads the unit and its faulted copy into Yosys,
flattens both, matches their signals by name with ``equiv_make`` and proves
every match with ``equiv_simple`` (over two cycles for m11 and m30, with
``equiv_induct`` after it). The table is built with ``IdW`` 4 and 64 slots.
Every RAM is replaced by a view that wraps an empty core. The core pins are
named wires of both copies, so each is matched and proven, and the core
output is shared by the copies. The write address is zeroed without a
write, because the RAM ignores it then. Signals left out of the match are
``write_slot_q`` and the RAMs' raw write address for m11, and ``req5_q``
and ``req6_q`` for m30. Each script was also run on a faulted copy that
changes the outputs, and failed as it should:

- m04 with ``count_upd.old_cls`` left at the default (9 unproven);
- m05 with ``hi`` compared against ``lat_min`` (288 unproven);
- m11 with ``write_q`` also reset high (3 unproven);
- m30 with ``taken`` set only without valid (1 unproven).

Each proof takes under two minutes. eqy and a SymbiYosys miter were not
tried for these rows.
