Trace funnel test plan
======================

The trace funnel is checked at the top level by one class-based testbench,
``tb_funnel``, around a transaction-level reference model written from the
trace funnel interface specification. Expected values come from the model,
never from the design. The model is cycle-exact: it is stepped at every
rising edge with the pins of the cycle before it and predicts every output
of the next cycle.

The testbench drives the funnel through plain classes (no UVM):

- an APB manager with back-to-back transfers, random ``pprot_i`` and random
  address bits 1:0;
- one record source per input, idle, random, in long bursts or always
  valid. Valid and data are held until the handshake, and every record
  carries its input number and a sequence number of its own input;
- one trigger driver per input, keeping the four-phase handshake (raise,
  hold until the acknowledge is seen, drop, wait for the acknowledge to
  fall) with random gaps, or raising on request so that several inputs rise
  at one edge;
- a responder on the upward pair with a random acknowledge delay and
  release, and a driver of ``halt_i`` with random pulses;
- background threads that pop a FIFO capture and read random registers
  while traffic runs.

Builds
------

.. list-table::
   :header-rows: 1

   * - File list
     - ``Inputs``
     - ``Entries``
     - Used for
   * - ``dv/funnel/tb/tb_funnel.f``
     - 8
     - 4,096
     - every test
   * - ``dv/funnel/tb/tb_funnel_small.f``
     - 3
     - 1,024
     - the main tests again, with short fills and few requesters
   * - ``dv/funnel/tb/tb_funnel_ideal.f``, ``tb_funnel_ideal_small.f``
     - 8, 3
     - 4,096, 1,024
     - a second copy of the model stands in for the design, to check the
       testbench and the audit against the model

Checks
------

The scoreboard compares in every cycle, out of reset and in it:

- ``src_ready_o``, ``mon_trig_ack_o``, ``mon_halt_o``, ``trig_o`` and
  ``irq_o``;
- ``pready_o`` in every access cycle, so the wait states of each
  ``BUF_DATA0`` fetch (3, or 4 when the bank is written at the bank read
  edge) and none elsewhere;
- ``pslverr_o`` and ``prdata_o`` of every transfer, whoever issued it.

Buffer entries are seen only through the readout. Since the model holds the
buffer, every fetched entry is compared word by word through ``BUF_DATA0``
to ``BUF_DATA3`` and ``BUF_TAG``. The model takes the record handshakes as
the pins show them, so a wrong ``src_ready_o`` is reported once and does not
shift the later checks.

An audit checks every capture that a test reads out, from the sources' logs
and the events seen at the pins, without the model:

- each monitor record read was offered and taken from its input, its data
  is unchanged, and the records of one input come in sequence order with no
  gap and no repeat. A capture read whole continues the previous one;
- the old tag bit is set exactly for records taken before the ARM edge;
- START is entry 0 and carries the ARM edge's timestamp, and STOP is the
  last entry and counts ``ENTRY_COUNT`` entries;
- entries written equal the records taken (the growth of ``TAKEN``) plus
  the funnel's own records;
- every TRIGGER record matches an event at the pins by source and
  timestamp, and the events whose effect edge has ARMED or POST before it
  equal the TRIGGER records read plus the growth of ``TRIG_REC_LOST``.

The counts are checked only when the whole capture was read, that is, when
a circular buffer did not wrap or a FIFO was popped from its ARM.

The testbench top asserts that outputs and read data are known and that
``trig_o`` falls only after ``trig_ack_i``. Every test has a cycle watchdog
(``+max_cycles``, 400,000 by default).

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``top_smoke``
     - one capture with random sources, a PULSE capture trigger and a post
       count
   * - ``top_regs``
     - reset values, every ``pslverr_o`` case (unlisted words, ``TAKEN`` and
       ``EVENTS`` above ``Inputs``, writes to read-only words, refused
       commands, refused fetches, ``BUF_RDPTR`` in FIFO mode and out of
       range, ``POST_COUNT`` above ``Entries`` - 2), ``pstrb_i`` on every
       writable word and on ``CMD`` and ``IRQ_STATUS``, the shared
       holding register, a hardware set against a clear at one edge, shadow
       and live registers
   * - ``top_random_s*``
     - six captures each of random mode, stop-when-full, post count, masks,
       sources, triggers, halts, pulses, enables, interrupt enables,
       watermarks and interrupt clears, with pops and register reads under
       traffic
   * - ``top_bursts``
     - as ``top_random`` with long bursts on every input
   * - ``top_one_input``
     - one input alone writes one entry every cycle (measured on
       ``ENTRY_COUNT``)
   * - ``top_enables``
     - ``INPUT_EN`` written every few cycles, with random strobes, in
       circular and FIFO captures
   * - ``top_circular_wrap``
     - wrap with every input busy, fetches at random ``BUF_RDPTR`` during
       and after the capture
   * - ``top_fifo``
     - a FIFO that fills and holds its inputs at ``Entries`` - 2, then pops
       and a post-count stop, stop-when-full with slow pops, and
       stop-when-full after a capture trigger with no pops
   * - ``top_post_zero``, ``top_post_max``, ``top_post_random``
     - ``POST_COUNT`` 0, ``Entries`` - 2 and random with every input busy,
       in circular and FIFO mode; exactly ``POST_COUNT`` entries lie between
       the capture record and STOP
   * - ``top_arm_disarm``
     - DISARM under traffic; DISARM at the effect edge of a capture trigger,
       so that an ARM two cycles later is refused while the capture record
       and STOP wait; ARM two cycles after DISARM, at the edge that writes
       STOP; DISARM at the edge of the last post-count grant; a capture
       trigger sampled 3 edges before ARM, taking effect at the edge that
       grants START
   * - ``top_trig_random``
     - triggers on random inputs with random gaps, halts and masks
   * - ``top_trig_all``
     - every input, and ``halt_i``, raising at one edge
   * - ``top_trig_storm``
     - triggers on every input as fast as the handshake allows, ``halt_i``
       every few cycles and pulses, with every input busy
   * - ``top_halt_pulse``
     - ``halt_i`` routed to channels and monitors but never to ``trig_o``,
       pulses in every state, a pulse while DISARMED after reset
   * - ``top_latency``
     - every event reaching ``mon_halt_o``, ``trig_o`` on a free pair and
       the capture interrupt in the cycle after edge s+4, counted from the
       pins, with single inputs and every input at one edge
   * - ``top_all_busy``
     - every input always valid: one entry written every cycle for 10,000
       cycles, and the most grants between two grants of one input, from
       the model's log of every grant and from the entries read, at most
       ``Inputs`` + 1, with and without a busy trigger-record queue
   * - ``top_fetch_rate``
     - fetches back to back while an entry is written every cycle, in
       circular mode before and after wrap and in FIFO mode; every fetch
       has 3 or 4 wait states and no write is missed
   * - ``top_reset_capture``
     - reset in mid-capture, with an APB transfer (``TIMESTAMP_LO``,
       ``STATUS``, an ARM, a ``CTRL`` write) whose access phase is the first
       cycle after reset
   * - ``top_trig_reset``
     - triggers and ``halt_i`` high before, during and right after reset,
       each an event at the first edge after the end of reset
   * - ``top_every_source``
     - every input and ``halt_i`` rising at the edge that completes a PULSE
       write, so that every source has an event at one effect edge, with
       and without a capture trigger among them
   * - ``top_full_stop_pop``
     - one input filling a FIFO with stop-when-full, and a single pop whose
       load comes at the edge that grants STOP. The pop is swept over the
       grants ahead of the stop, with and without a capture record mid-fill,
       and only the capture that meets it is read out
   * - ``top_review_f1`` to ``top_review_f8``
     - the rows of the design review (F5 is the system test
       ``sys_tree_f5``), see below

The review tests are directed:

- F1: captures with every input busy stop by DISARM and by post count. Each
  skid buffer holds two records at the stop, ``src_ready_o`` stays low, and
  the next capture writes all ``2 x Inputs`` of them after START, old, and
  counted in ``TAKEN``.
- F2: with every input busy and ``POST_COUNT`` 0, input 0 queues a TRIGGER
  record 1 to 3 cycles before input 1's capture trigger; the capture record
  is written and STOP follows it at once.
- F3: a trigger storm under traffic and a DISARM that leaves records in the
  queue; events while STOPPED and DISARMED count in ``EVENTS``,
  ``EVENTS_HALT`` and ``EVENTS_PULSE`` but write no record, and START is
  entry 0 of the next capture.
- F4: one input streaming into a FIFO with stop-when-full; input 1's
  trigger is raised from the pins so that its effect edge is the edge at
  which the granted level reaches ``Entries`` - 2, one edge before and one
  edge after. The capture record and STOP are both written, and
  ``BUF_LEVEL`` ends at ``Entries`` (``Entries`` - 1 when the trigger comes
  after the stop).
- F6: a capture stopped with ``BUF_RDPTR`` at 90 after 90 pops (FIFO) or a
  write (circular); after ARM ``BUF_RDPTR`` reads 0 and the first pop is
  START.
- F7: a storm under full traffic; every event is a TRIGGER record or a lost
  count, and some are lost.
- F8: one input at a time disabled in mid-capture; ``TAKEN`` of that input
  reaches every record it handed over, and its skid buffer empties.

Results
-------

``make funnel-test`` ran the 146 rows of the funnel test table, the 69
top-level rows among them, on Verilator and on the team simulator, and all
of them passed. The measured figures below come from that run, on
Verilator.
The team simulator runs the default build of ``top_all_busy``,
``top_latency`` and ``top_review_f7`` too; its random stream differs, so
where its figure differs the table gives it in parentheses.

.. list-table::
   :header-rows: 1

   * - Figure
     - Default build
     - Small build
     - Requirement
   * - Entries written in the 10,000-edge window of ``top_all_busy``
     - 10,003 in 10,003 edges
     - 10,003 in 10,003 edges
     - one entry every cycle
   * - Most grants between two grants of one input, ``top_all_busy``,
       without and with a busy queue
     - 8 and 9
     - 3 and 4
     - at most ``Inputs`` + 1
   * - Events on time at ``mon_halt_o``, ``top_latency``
     - 264 of 264
     - 264 of 264
     - every event, 4 cycles
   * - Free-pair fires on time at ``trig_o``, ``top_latency``
     - 187 of 187 (191 of 191)
     - 191 of 191
     - every fire, 4 cycles
   * - Capture triggers on time, ``top_latency``
     - 24 of 24
     - 24 of 24
     - every capture trigger, 4 cycles
   * - Fetch wait states at full write rate, ``top_fetch_rate``
     - 3 in 1,344 fetches, 4 in 456
     - 3 in 1,446 fetches, 4 in 354
     - 3, or 4 behind a write to the bank
   * - Events in a storm, ``top_review_f7``, first round
     - 1,584: 107 records, 1,477 lost (1,580: 107 records, 1,473 lost)
     - 186: 57 records, 129 lost
     - every event a record or a count

The model's stand-in rows (``tbself_*``) passed as well. No test is listed as
a known issue.

Cover points
------------

The model and the tests count named cover points, printed on a ``cover:``
line at the end of every test. A test fails when a point it requires was
never hit.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
   * - Grants
     - ``grant_start``, ``grant_capture``, ``grant_stop``, ``grant_queue``,
       ``grant_old_record``, ``grant_at_stop_edge``,
       ``capture_ahead_of_queue``, ``capture_at_start_grant``
   * - Stops
     - ``stop_post``, ``stop_post_zero``, ``stop_disarm``, ``stop_full``,
       ``stop_reasons_meet``, ``capture_at_disarm``, ``capture_at_full``,
       ``grant_stop_full_at_pop``
   * - Run control
     - ``arm_circular``, ``arm_fifo``, ``arm_fifo_stop_full``,
       ``arm_with_old_records``, ``arm_refused_busy``, ``arm_at_stop_write``
   * - Merge and buffer
     - ``skid_full``, ``fifo_no_room``, ``wrap``, ``fetch_bank_wait``,
       ``rdptr_write``
   * - Triggers
     - ``trig_raised``, ``trig_merged``, ``trig_merged_at_fall``,
       ``trig_several_one_edge``, ``trig_all_inputs_one_edge``,
       ``event_halt``, ``event_pulse``, ``event_at_arm_edge``,
       ``event_every_source``, ``trig_rec_lost_full_queue``,
       ``trig_rec_lost_emptied``
   * - Registers and reset
     - ``apb_slverr``, ``apb_back_to_back``, ``irq_set_beats_clear``,
       ``irq_level``, ``clear_with_count``, ``apb_first_cycle_after_reset``

Coverage
--------

``make funnel-coverage`` builds every Verilator testbench of
``dv/funnel/tests/tests.txt`` with line and cover-point coverage, runs its
Verilator rows (unit, system and top-level) and merges the results with
``verilator_coverage``. Lines and branches are counted only in the files of
``rtl/funnel/gz_funnel.f``, which include the RAM wrapper and the reset
synchronizer. Verilator counts statements in processes, so a continuous
assignment has no line of its own. The report,
``build/funnel-coverage/report.txt``, gives lines and branches per file, the
RTL cover points, the points of Cover points and every uncovered line, and
the annotated sources are written beside it. The test-plan points are summed
over the ``cover:`` lines that the model prints at the end of every
``tb_funnel`` test.

The run fails below 90% of lines or of branches, on an RTL cover point or a
test-plan point that was never hit, on a cover line that cannot be parsed or
a top-level test that prints none, on a failed test that is not a known
issue, on a test that wrote no data, on a missing exclusions file and when a
source changed during the run. ``make ci`` runs it.

Exclusions
~~~~~~~~~~

``dv/funnel/coverage/exclusions.txt`` lists what is left out of the count,
each entry with its reason. It is empty: no line, branch or cover point is
excluded. Two RTL cover points that no stimulus could hit were corrected
instead. ``c_back_to_back`` of the register file now asks for a completed
transfer, a setup cycle and an access cycle in a row, as APB4 has them, and
``c_every_source_kept`` of the trigger-record queue asks for every source's
record queued at one edge (``Inputs`` + 2 places), which is the most one
edge can bring.

Figures
~~~~~~~

The last ``make funnel-coverage`` ran 100 Verilator rows and measured 99.1%
of lines (671 of 677) and 98.5% of branches (203 of 206). Every RTL cover
point was hit, and so was each of the 44 test-plan points. With ``JOBS=3``
and an empty build folder the run took 3 minutes 52 seconds on a shared
machine.

The RTL points ``c_every_source`` and ``c_full_stop_free`` were first hit by
the unit testbenches alone. The tests ``top_every_source`` and
``top_full_stop_pop`` reach them at the top level, and the model counts them
as ``event_every_source`` (every input, ``halt_i`` and PULSE at one sampling
edge) and ``grant_stop_full_at_pop`` (a pop frees an entry at the edge that
grants the STOP of a full stop).

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - What is missed
   * - ``gz_funnel_cap.sv``
     - 98.9%
     - 97.7%
     - lines 68 and 69, the carry into the upper half of the time counter
       and the step of that half. The first carry comes 2^32 edges after
       reset, which no run reaches, so the lines are left in as misses and
       the proof ``now`` covers them
   * - ``gz_funnel_cti.sv``
     - 97.2%
     - 94.1%
     - lines 94 to 98, the two arms of ``source_number`` that return the
       numbers of ``halt_i`` and PULSE. ``EVENTS_HALT``, ``EVENTS_PULSE``
       and the source field of every TRIGGER record need both arms, and the
       model checks them, but Verilator 5.052 counts no hit on an arm that
       ends in ``return``. A small function of the same form, called in a
       loop, showed zero on such an arm although its result depended on it.
       The lines are left in as misses
   * - every other file
     - 100%
     - 100%
     -

A run over the top-level rows alone
(``scripts/coverage.py --block funnel --only top_``) missed, beyond these lines, only the saturation of ``TAKEN``
and ``TRIG_REC_LOST`` (one branch each, and ``c_taken_full``), which the
top level cannot reach (see Not tested). The unit testbenches of the input
port and the cross-trigger matrix preset those counters and reach it.

Formal proofs
-------------

``make funnel-formal`` runs every SymbiYosys file of ``dv/funnel/formal``
and then every harness in the simulator (two seeds of 20,000 cycles under
``tb_formal``, with resets in mid-traffic). It is part of ``make ci``. Each
harness drives its units from free inputs, keeps the shadow state that its
properties need, and states every property twice: as an immediate assertion
for the prover and as a concurrent assertion for the simulator. Beside each
proof but ``now`` a cover run from reset shows that the cases the properties
are about are reached. The first carry of the time counter comes 2^32 edges
after reset, beyond any cover run. Every proof below is unbounded.

.. list-table::
   :header-rows: 1

   * - Task
     - Units and size
     - Engine
     - Properties
   * - ``rec:control``
     - ``gz_funnel_in`` and ``gz_funnel_arb``, ``Inputs`` 3, a reduced run
       state from the harness
     - PDR
     - at most one grant an edge; a write of input n only while a record of
       n is in flight; an input requests exactly while it holds records not
       yet in the write register; a requesting input waits at most
       ``Inputs`` other ordinary grants
   * - ``rec:data``
     - as ``rec:control``, its control properties assumed
     - 4-induction
     - a tracked record (any input, any place in its input's order, all 128
       bits free) reaches the write register once, in its input's order,
       with its data, input number and old bit
   * - ``buf:write``
     - ``gz_funnel_cap`` and ``gz_funnel_buf``, 1,024 entries, free
       requesters, macros cut with free read data
     - PDR
     - every grant is written at the next edge to the next index since ARM;
       a read and a write never share a bank in one cycle; the load comes 2
       or 3 cycles after the fetch
   * - ``buf:free``, ``buf:free_wide``
     - as ``buf:write``, 8 and 32 entries in the wrapper's flop form
     - 2-induction
     - FIFO mode: a held entry is never overwritten, the entry freed at the
       last edge is not written at this one, a fetch reads a held entry, and
       ``BUF_LEVEL`` equals the held count
   * - ``buf:post``, ``buf:post_full``
     - as ``buf:write``, 8 entries with every ``POST_COUNT``, and 1,024
       entries with ``POST_COUNT`` 0 to 7
     - PDR
     - exactly ``POST_COUNT`` entries between the capture record and a
       post-count STOP, at most that many for the other reasons; the
       capture record is written once and before STOP; nothing is written
       after STOP until ARM
   * - ``buf:full``, ``buf:full_wide``
     - as ``buf:free``, 8 and 32 entries
     - 2-induction
     - after an edge taken while ARMED or POST the state is STOPPED exactly
       when there was a DISARM, the post count ended, or FIFO mode with
       stop-when-full has granted level and kept entries reaching
       ``Entries``, with the first of these as the reason; granted level
       and kept entries never pass ``Entries``; an ordinary grant only
       while capturing and, in FIFO mode, with room, so hold mode writes
       nothing while full; with room and a request an ordinary grant is
       made, so writes resume after a free
   * - ``path:prove``
     - ``gz_funnel_in``, ``gz_funnel_arb``, ``gz_funnel_cap`` and
       ``gz_funnel_buf`` together, ``Inputs`` 3, 8 entries in the wrapper's
       flop form
     - 4-induction
     - a tracked record is written once, in its input's order, at the index
       of its place in the write order since ARM, with its data and old
       bit, and its RAM word holds it until that index is written again
   * - ``buf:data``
     - as ``buf:free``, 8 entries, write properties assumed
     - 2-induction
     - a fetch returns the last entry written at its index before the bank
       read
   * - ``cti:prove``
     - ``gz_funnel_cti`` with ``gz_funnel_trq``, ``Inputs`` 3, run state,
       grants, pops and ARM from a harness model
     - 10-induction
     - every event (monitor rise, ``halt_i`` rise, PULSE) acts exactly at
       the fourth edge after its sampling edge under the masks in force at
       that edge: ``mon_halt_o``, the capture trigger, the channel interrupt
       bits and ``trig_o`` when the upward pair is free; the capture record
       and its hold until granted; ``mon_trig_ack_o`` follows
       ``mon_trig_i`` by one edge; ``trig_o`` rises only with the
       acknowledgement low and falls only after it is high; ``trig_o``
       rises only for an event other than ``halt_i``; ``EVENTS``,
       ``TRIG_MERGED`` and ``TRIG_REC_LOST`` with saturation and CLEAR;
       queue occupancy, and a tracked record reaching the queue head in
       source order; outputs low in reset
   * - ``cti_top:prove``
     - the whole ``gz_funnel``, ``Inputs`` 2, 1,024 entries, macros cut
     - 20-induction
     - the same latency, handshake and ``halt_i`` rules at the pins, with
       PULSE from the edge that completes its APB write, masks written with
       lane strobes and applied at an accepted ARM, and events at the first
       edge after reset
   * - ``now``
     - ``gz_funnel_cap``, 1,024 entries, every input low
     - 2-induction
     - the time counter, counted in two halves, equals a plain 64-bit count
       from reset, through the carry into its upper half and its wrap

The whole run takes about one and a half minutes with ``JOBS=2``
(``buf:data`` 48 to 67 s, ``cti:prove`` 19 s, every other task under 15 s).
The harnesses were checked against deliberate faults in scratch copies of
the RTL, none of which was committed. All 20 in the matrix were caught. Of
about 25 on the record path, 21 were caught and two could not be reached;
the last removed stop-when-full, which ``buf:full`` now catches, as it
catches a ``stop`` without the full term. Three more faults on the path
(the head slot loaded from the source, the write pointer kept at ARM, the
bank row taken from the read address) fail ``path:prove``. A time counter
whose carry is decided one value late, or whose upper half steps by two,
leaves ``now`` undecided, and a matrix that borrows into the upper half of
the record time at one low-half value too many fails ``cti:prove``.

What the proofs leave open:

- The RTL's own concurrent assertions are not proven. The proof front end
  defines ``SYNTHESIS``, under which the assertion macros are empty.
  Without it the front end refuses implication, ``$stable``, ``$onehot0``
  and ``$isunknown`` in a property, and takes only a plain expression with
  ``$past``. The RTL assertions run in every simulation, and the harnesses
  state the properties above in their own words.
- The neighbours of each harness are models of legal behaviour, not the
  RTL: the register file and the matrix for the record path, the capture
  control and the merge for the matrix. The wiring of the top is proven
  only for the trigger pins (``cti_top``).
- The sizes lie below the specification's: ``Inputs`` 2 and 3, and the
  FIFO, stop, path and data proofs on 8 and 32 entries, below the 1,024
  that the capture control accepts in simulation. The free proof did not
  close on 1,024 entries in 10 minutes, nor the full ``POST_COUNT`` range
  in 14.
- The PDR proofs ``buf:post`` and ``buf:post_full`` depend on the order of
  the harness's netlist. Moving the harness's register-file model into a
  module of its own, with the same logic, took ``buf:post`` from about 4 s
  to over 10 minutes, so that model stays written out in ``fv_buf.sv`` and
  ``fv_path.sv``.
- STOP's entry count is compared on its low 4 bits. No proof states the
  macro tiling, the data of TRIGGER records after the queue head, or a
  cascade of funnels.

Not tested
----------

- Counter saturation: ``TAKEN`` (48 bits) and the 32-bit counters cannot
  fill in simulation at the top level, and the testbench does not preset
  them.
- The carry into the upper half of the time counter, first 2^32 edges after
  reset, which no simulation reaches; ``now`` proves it. The matrix's unit
  rows ``cti_random_carry``, ``cti_random_carry_sim`` and
  ``cti_random_wrap`` start its time input 4,096 edges before that carry or
  before the 64-bit wrap, so the borrow of its record time is simulated.
- ``Inputs`` other than 3 and 8 and ``Entries`` other than 1,024 and 4,096.
- Cascades of funnels, which are the system test's.
- ``prdata_o`` of a transfer with ``pslverr_o`` high and ``pready_o``
  outside an access phase, which the specification does not give.
- A reset asserted during an APB transfer; the tests reset with the bus
  idle.
- Records offered with ``src_valid_i`` dropped before the handshake, which
  the specification does not allow.
