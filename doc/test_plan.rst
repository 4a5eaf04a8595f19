Test plan
=========

The block is checked by one class-based testbench at the top level and by
unit testbenches for the hardest units (transition recorder, compressor,
matcher, with smaller ones for the trigger unit and the register file). The
reference model is a transaction-level SystemVerilog class written from the
interface specification. Expected values come from the model, never from the
design. Every test runs in Verilator and in the simulator, with assertions on,
on fixed seeds, from a random initial register state.

``dv/tests/tests.txt`` lists the runs and ``dv/tests/known_issues.txt`` the
runs that fail on the design as it stands, each with its reason. ``make
test`` runs them all.

Two outcomes depend on how far the matcher engine has come, which the model
does not follow: job-queue and ring drops, and the order in which a late store
and a STORE decided at a close take their places. A test that times its
closes against a long compare declares these to the model, which otherwise
takes every late store as placed before the next STORE decision.

Top-level checks
----------------

The scoreboard compares, against the model:

- ``trig_o`` on every cycle, and independently that every rise is exactly 16
  edges after the sampling edge of a triggering sample;
- every event record popped from the FIFO;
- every valid state and transition entry read back through TBL_READ after
  DISARM, with the counters;
- every read of ``TRACE_STATUS``, on the bits the model can time from the AXI
  handshakes, the ``TRACE_RDPTR`` writes and the enable (``full`` as it was
  one cycle before the access phase);
- ``pslverr_o`` of every write, including ``TRACE_BASE`` and ``TRACE_SIZE``
  written while a burst is in flight after a disable;
- every record on the record stream, as described under Record stream tests;
- the invariants: outgoing counts of every state sum to its exits, all
  transition counts plus the overflow counter equal the samples taken minus
  one for each arm, exactly one new-transition record per sample insertion
  and none for a known key, and (with the transaction half) no transaction
  counted twice or stored without its count.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_smoke``
     - end-to-end path from the bus to APB readout
   * - ``top_random_s*``
     - protocol-like traffic with random configuration, gaps, acknowledge
       delays and several arms
   * - ``top_chatter_10k``
     - a state change on every cycle for 10,000 cycles with no count lost
   * - ``top_trigger_latency_s*``
     - the 16-cycle trigger point on every trigger
   * - ``top_fill_s*``
     - transition fill at the first insert failure on random keys (R1), and
       the dictionary's figure
   * - ``top_corner``
     - a count preloaded below saturation as a change and a self-loop, the
       dictionary filled then unknown states mixed with repeats (R6), failed
       self-loops (R5), forbidden and required preloads, keys crafted to fill
       one set in every bank
   * - ``top_reads_chatter``
     - table reads complete within their bound under A B A B chatter (R10,
       C2)
   * - ``top_reset_s*``
     - reset alone in mid-traffic, then an APB access and a sample in the
       first cycle after reset
   * - ``top_apb``
     - reset values, PSLVERR cases, strobes, W1C and the LO/HI latch
   * - ``top_reset_apb_s*``
     - APB reads and writes held in the access phase while ``rst_ni`` is
       low: ``pslverr_o`` and ``pready_o`` low at every edge of the reset,
       nothing written, then an access in the first cycle after reset
   * - ``top_evt_pop_s*``
     - the transfer right after an EVT_POP reads valid, the lower FIFO level
       and the popped record, whichever of ``EVT_STATUS`` and ``EVT_DATA0``
       to ``EVT_DATA3`` it reads first
   * - ``top_evt_pop_empty``
     - EVT_POP on an empty FIFO with the writer disabled and enabled:
       ``EVT_STATUS.valid`` clear at the next access and after it,
       ``ERROR.pop_empty`` set, ``EVT_DATA`` kept

Transaction, trace and sweep tests
----------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_txn_back_to_back``
     - back-to-back known four-sample transactions matched with no drop
   * - ``top_txn_runaway``
     - runaways repeated, cut on a state and run pair and inside a released
       block, and one of exactly 256 tokens (R7, R11)
   * - ``top_txn_runaway_key``
     - a runaway with the tokens of a stored complete transaction is new
       and triggers (C4)
   * - ``top_txn_learn_mid``
     - an idle state learned inside a transaction, the learned table full
   * - ``top_txn_c2``, ``top_txn_c1023``
     - the limits of C, the empty transaction (R13)
   * - ``top_txn_gap``
     - one new transaction repeated at every idle gap from 1 to 40 (R3)
   * - ``top_txn_collide``
     - narrow-signature build with alternating and back-to-back collisions
       (R4)
   * - ``top_txn_pool2048``
     - 2,048 distinct four-token transactions stored and read back (R2)
   * - ``top_txn_drops``, ``top_txn_drops_dir``, ``top_txn_drops_ring``
     - every drop reason forced and counted
   * - ``top_txn_sameset``
     - two new transactions in one directory set a few cycles apart (R14)
   * - ``top_txn_drain``
     - the drain waits for the matcher, CLEAR after DISARMED (C1)
   * - ``top_txn_ovf_idle``
     - idle and active samples folded into the overflow ID (C5)
   * - ``top_txn_limits``
     - run and repeat limits of the compressor
   * - ``top_txn_matcher``
     - narrow-signature build: colliding bursts at every gap from 0 to 8
       idle samples, single-signature bursts, a job queue driven full behind
       a 256-token compare, and mixed new, known and colliding closes; exact
       counts and drops, one trigger or merge per new transaction
   * - ``top_txn_late_order``
     - narrow-signature build: bursts behind a 256-token compare with a
       colliding close ahead of a new signature, then colliding, new, known
       and repeated closes, so every new signature takes its place ahead of
       the queued late stores; every directory entry, head chunk, chain,
       count and late record compared
   * - ``top_trace_basic``, ``top_trace_wrap``
     - records in memory against the model, wrap, full buffer and drops
   * - ``top_trace_error_mid``
     - an error on a middle burst with others outstanding (R9)
   * - ``top_trace_err_resume``
     - resume only after every old response (C3)
   * - ``top_trace_en_after_resp``, ``top_trace_en_bursts_out``,
       ``top_trace_clr_then_en``, ``top_trace_err_disabled``
     - enable, clear and error response in four orders: the writer restarts
       at offset zero only after the clear and every old response, with
       ``TRACE_LOST`` kept
   * - ``top_trace_clr_disabled``
     - ``TRACE_ERR_CLR`` while the writer is disabled with records waiting:
       writing resumes at the rewind point, the event FIFO is not drained
       until the enable, which starts the buffer over at offset zero
   * - ``top_trace_enable_again``
     - a write of 1 to ``TRACE_CTRL.enable`` while it is set, every 5 to 60
       cycles under traffic: every burst continues where the last one ended
   * - ``top_trace_base_busy``
     - ``TRACE_BASE`` and ``TRACE_SIZE`` written after a disable while
       bursts are held: refused and unchanged; taken once idle
   * - ``top_trace_rdptr_gap``
     - a 256-byte buffer read one record at a time: no new AW rises in the
       second or third cycle after the edge of a ``TRACE_RDPTR`` write
   * - ``top_trace_clr_race``
     - an error response from 6 edges before to 3 edges after a
       ``TRACE_ERR_CLR`` write; a response after the write edge keeps the
       error
   * - ``top_trace_err_stop_s*``
     - an error response with four bursts out and the next one ready, alone
       and 1 to 4 edges after an OKAY that frees a slot, and one taken while
       an AW waits for ``awready``: no new AW after the error edge, the
       waiting AW stays and fails, ``TRACE_LOST`` and the rewind exact
   * - ``top_trace_wmark_s*``
     - ``IRQ_STATUS.trace_wmark`` and ``irq_o`` below, at and above the mark,
       after ``TRACE_RDPTR`` writes and clears, and never set for the stream
   * - ``top_trace_restart_flight_s*``
     - a memory enable with bursts out that respond 60 cycles late:
       ``TRACE_WRPTR`` reads zero at every second cycle until they have all
       responded, then counts the new buffer alone
   * - ``top_trace_restart_wmark``
     - a memory enable on a smaller buffer after a run that left the old
       write pointer above the new mark: ``TRACE_WRPTR`` zero and
       ``trace_wmark`` clear, then set by the new records at the mark
   * - ``top_sweep_states``, ``top_sweep_trans``, ``top_sweep_live``,
       ``top_sweep_cancel``
     - every table swept in full, sweeps while monitoring (R10, C2), cancel
   * - ``top_sweep_table_s*``
     - ``SWEEP_CTRL`` = 3 refused with ``pslverr_o`` and the old table kept
       and swept; SWEEP_CANCEL right after SWEEP_START, while entries are
       skipped, inside a chunk chain, with no burst accepted and beside
       table reads, each an exact prefix; full sweeps and CLEAR after
   * - ``top_reset_axi``
     - reset in mid-burst and mid-sweep with errors under backpressure, then
       an access on every port in the first cycle after reset (R8)

Record stream tests
-------------------

The sink drives ``rec_ready_i``, high on every cycle unless a test sets a
ready share and stalls, and checks the handshake at every edge: no record in
reset, a presented record held with the same data until its beat, no unknown
value. Tests that never enable the stream fail if ``rec_valid_o`` ever rises.

The stream checker takes the beats of one enable and compares them with the
model. Event records must come in the model's order, with the records
skipped over counted in ``EVT_DROPS``, and matcher records in theirs. Sweep
records go to the sweep comparison of the test, exact after DISARM and, for
a sweep while ARMED, between the model taken before the sweep and after it.
The checker bounds the edge at which the writer took each record from the
beats (at most three held, a take presented two edges later at the
earliest, one take an edge) and, for an event record, from the edge that
wrote it into the FIFO. With these bounds it checks the alternation wherever
they decide it, that a record was dropped only when the FIFO could be full
and kept only when it could have room, and that no record left before it
could have been taken. While the writer is enabled for the stream, AW and W
must stay low and ``TRACE_WRPTR``, ``TRACE_RDPTR``, ``TRACE_LOST``, the
watermark interrupt and ``TRACE_STATUS.full`` must not change.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_stream_random_s*``
     - random configuration, ready share and stalls of 20 to 400 cycles, a
       sweep started while ARMED among the event records, then the other
       table swept after DISARM on a second enable
   * - ``top_stream_throughput``
     - a new state on every sample with ``rec_ready_i`` always high: 900
       beats on 900 consecutive edges, no drop
   * - ``top_stream_dest_s*``
     - ``dest`` written while enabled for memory and for the stream (no
       effect until the next enable), a switch each way after
       ``TRACE_STATUS.idle``, and a disable with a record presented: it
       stays, at most three records follow, and the rest are popped in
       order; then a memory enable while the stream holds records, which
       leave on the stream ahead of the records written to memory
   * - ``top_stream_switch_s*``
     - a switch to the stream with four bursts held, one failing: the
       stream runs while the error is set, the memory path finishes after
       ``TRACE_ERR_CLR``, and every record is in memory or on the stream in
       take order
   * - ``top_stream_reset_s*``
     - reset with a record presented and more held, an APB write and a
       sample in the first cycle after reset; the held records never come
       out and the destination is memory again
   * - ``top_stream_drops_s*``
     - stalls of 300 to 1,500 cycles: drops counted, ``IRQ_STATUS.evt_drop``
       set, every trigger 16 cycles after its sample

Each test fails when it misses its case: no drop under the long stalls, no
event record inside the live sweep, no record presented at the disable, or
fewer beats than new states.

The checker cannot tell when the sweep has a record ready. Two event records
in a row are taken as wrong only when the sweep record of the next index
follows and the record before it was taken at least 64 edges earlier, a
bound the specification does not give. Matcher records have no write edge,
so the drop check is skipped in a segment that holds one, and after an
enable with records already in the FIFO.

Unit tests
----------

The unit testbenches drive one unit against a behavioural model of their
own: ``trans_unit_*`` (merge buffer, run register, write-back, stash,
saturation), ``dict_unit_*``, ``comp_*`` (compression rules, window, every
depth, runaway cuts, narrow signature), ``match_*`` (job queue, engine,
collisions, drops, arbitration), ``sweep_unit_*`` (full sweeps, and a
cancel in every step of the engine: idle, each table read and a chunk read
with and without its port, a table or chunk record offered, and the done
cycle),
``trace_unit_alternate_*`` (event and sweep records alternate),
``trace_unit_restart_*`` (restart with an error set, with bursts in flight
and while busy, checked against the memory image),
``trace_unit_enable_*`` (``TRACE_WRPTR``, the watermark and the full flag
from a memory enable until the restart),
``trig_unit`` and ``regs_unit`` (also that ``TRACE_STATUS.full`` reads as it
was one cycle before the access phase, and that a read whose setup phase
falls in reset returns its own register). The model
itself has a self-test with two replays in Python (``dv/model``), run first
by ``make test``.

Coverage and formal
-------------------

Formal proofs
~~~~~~~~~~~~~

We prove with SymbiYosys the properties that random simulation reaches least
often, on the shared FIFO and the protocol-facing units. Each proof has a
harness in ``dv/formal`` that drives the unit from free inputs through a
legal environment. The harness states every property twice: as an immediate
assertion for the prover, and as a concurrent assertion that the simulator
runs from random stimulus (two seeds of 20,000 cycles, with resets in
mid-traffic). ``make formal`` runs both, in about six minutes on eight
cores. A failed, errored or undecided proof fails it, unless
``dv/formal/known_issues.txt`` lists it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Result
     - Properties
   * - ``gz_fifo``
     - Depth 3 and 4, data are 4-bit sequence numbers
     - full proof (PDR)
     - the head is always the next number pushed, so nothing is lost,
       duplicated or reordered; the count equals pushes minus pops; valid and
       ready follow the count
   * - ``gz_trig``
     - as built, event RAM macro cut out (its data are free)
     - full proof (PDR)
     - ``trig_o`` rises only when ``trig_o`` and ``trig_ack_i`` were low in
       the cycle before; every fire is raised or merged, never both, and
       nothing else raises or merges; ``TRIG_MERGED`` counts every merge;
       ``trig_o`` holds until an acknowledge and falls on it; a popped record
       is back exactly one cycle after its pop, a pop lowers the level by at
       most one at its own edge, and a pop at the edge of a record that finds
       the FIFO full leaves 63 entries
   * - ``gz_sweep``
     - as built
     - full proof (PDR)
     - a port request keeps its index until its acknowledge; each
       acknowledge goes to exactly one of the register file and the sweep,
       at that requester's index; the sweep uses one port at a time; a
       waiting register-file read sees at most one sweep read on its port;
       the sweep never holds table 3 and holds a port only while it requests
       one; after a cancel the sweep stalls only on the acknowledge of a port
       it holds or the take of the record it offered, and offers no record
       but that one
   * - ``gz_trace``
     - 16-bit AXI address, ``TRACE_SIZE`` 256 to 8,432 bytes, any aligned
       base; as built (four bursts of up to 16 beats) and small (two bursts
       of up to two beats, a 4-beat buffer, issue after 2 records or 2
       cycles)
     - unbounded proof (k-induction, length 3) at both sizes; bounded run
       at depth 25 and a cover run beside them
     - at most four AW outstanding; no burst crosses 4 KB or the buffer end;
       IDs 0 to 3 in turn, never reused while outstanding; W beats only
       after their AW and WLAST exactly on the last beat of each AW length;
       ``TRACE_WRPTR`` moves only over the oldest burst, once it and every
       earlier burst of the run came back OKAY, from its start to its end
       and within four cycles; after an enable, ``TRACE_WRPTR`` reads zero
       while old bursts answer and the next burst starts at offset zero, and
       no burst is in flight at that restart; no watermark interrupt while
       the restart waits; no new burst after an error response until
       ``TRACE_ERR_CLR`` and every earlier burst has sent its data and
       answered; ``TRACE_STATUS.error`` stays set until cleared

The trace writer's subordinate takes AW and W at will and answers any burst
whose AW and last W beat it has taken, in any order and with any response,
holding B until ``bready``. Software keeps base and size from reset, holds
``TRACE_RDPTR`` at zero while the writer is disabled, and advances it over
unread bytes. It may enable the writer at any time, also while an error is
set, and may issue ``TRACE_ERR_CLR`` in the cycle of a new error response.
The writer's burst count, burst length, beat buffer depth and issue limits
are parameters, so the same harness builds both sizes (tasks ``trace:prove``
and ``trace:prove_small``). The induction needs seven helper invariants over
the writer's slot table, beat buffer and pointers. They are proved with the
properties and also run as concurrent assertions in the simulator.

The bounded run (``trace:bmc``, depth 25) and the cover run (``trace:reach``,
depth 40, every cover reached between steps 10 and 22) stay beside the
proofs. ``make formal`` took 2.5 minutes for the four trace tasks on a loaded
machine. A PDR run without the invariants proved 11 of 18 properties in 20
minutes and is not used.

The formal model checks no record data, nor ``TRACE_LOST``, the full flag,
the watermark outside a restart or the 8-record and 8-cycle issue rule. Record order and loss
are checked by the unit tests ``trace_unit_restart_error``,
``trace_unit_restart_in_flight`` and ``trace_unit_restart_busy`` (memory
image against the records taken) and by the top-level trace tests.

Two faults of the trace writer were found by earlier bounded tasks and are
fixed in the RTL: an error response in the cycle of ``TRACE_ERR_CLR`` was
lost with the clear, and a restart while an error was set resumed at the
failed burst while ``TRACE_WRPTR`` read zero. Both cases are now inside the
software behaviour of the main tasks.

Coverage
~~~~~~~~

``make coverage`` builds every Verilator testbench of ``tests.txt`` with line
and cover-point coverage, runs its Verilator tests (known issues included),
merges the results with ``verilator_coverage`` and reports lines and branches
per RTL file in ``build/coverage/report.txt``, with every cover point and
every uncovered line. It fails below 90% of lines or of branches, on a cover
point never hit, on a test that wrote no data, or when a source changed
during the run. ``dv/coverage/exclusions.txt`` lists what is left out, each
with its reason. Only the macro simulation models are excluded.

The last ``make coverage`` (inside ``make ci``) took about three minutes and
measured 99.3% of lines (3,060 of 3,081) and 98.5% of branches (873 of
886). The files below 95% in either measure:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branches
     - What is missed
   * - ``gz_sweep.sv``
     - 92.4%
     - 94.4%
     - nine lines and two branches. The branches that end in ``return`` in
       the two functions (port owner, next index) show no hits, although the
       functions' entry counts exceed their other branches, so Verilator
       appears to count such a branch after its return; they are left in as
       misses
   * - ``gz_regs.sv``
     - 100%
     - 89.3%
     - three branches
   * - ``gz_comp.sv``
     - 100%
     - 89.3%
     - three branches
   * - ``gz_ctrl.sv``
     - 92.3%
     - 100%
     - four lines
   * - ``gz_hash_pkg.sv``
     - 66.7%
     - none
     - four lines of the hash functions

``gz_probe.sv`` misses the increment of the timestamp's upper half, which
needs 2^32 cycles, and ``gz_match_coll.sv`` two lines.

Every cover point is hit. ``c_state_sat`` in ``gz_dict_run.sv`` is hit only by
``dict_unit_state_sat``, whose count is preset through the RAM model, because
a 48-bit state count can be neither reached nor preloaded at the top level.

Mutants
-------

We plant one-line faults in copies of the RTL to see whether the tests
notice them. These faults are deliberate test bugs. Each one is applied to a
copy of the tree under ``build/mutants/`` and never becomes a switch in the
product.

``scripts/mutants.py draw`` picks lines with ``shuf`` (seeded, so a draw can
be repeated) from the committed unit RTL, leaving out packages, macro models,
simulation-only code, reset conditions and the reset values of data
registers. Half of the lines are control logic (conditions, case items,
valid, ready, pointer, counter and state registers) and half are datapath.
Each line gets one fault from a fixed list:

- invert a condition
- swap ``==`` and ``!=``, ``<`` and ``<=``, ``&`` and ``|``, ``+`` and ``-``
- change a constant to its value plus one, or to zero
- drop a term of an AND or an OR
- swap the two arms of a mux
- move a constant index by one

The rows go into ``dv/mutants/table.csv`` with the old text, the new text and
the test that should catch the fault, which is the unit's own test where the
unit has one. The table is committed before any run. Later draws only add
rows, and a row leaves only when its mutant does not build or its line is
gone.

``scripts/mutants.py run`` runs every named test once without a fault, then
runs each row in its own copy. A line that has moved since the draw is
followed through the edits. A mutant is killed when its test ends with TEST
FAILED, an ``$error`` or a failed assertion, the cycle watchdogs included. A
build error or a wall-clock time-out is no kill. A row whose line is gone or
whose mutant does not build is reported and not counted. The run fails on any
other row without a verdict, and on a survivor unless the row's status reads
``equivalent:`` with the proof or ``waived:`` with a reason. At most two rows
may be waived.

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS``. A
unit joins that list, and so CI, in the change where its own tests first
pass.

First draw
~~~~~~~~~~

Rows m01 to m30 were drawn with ``python3 scripts/mutants.py draw --count 30
--seed 1220``. The first run started before the table was committed, and no
run changed a row. The results below are from ``scripts/mutants.py run``
over every unit that has rows, the command behind ``make mutants``, on a
working tree that held edits still in progress in the compressor, matcher,
trace writer and transition recorder. m10 was run again after its line had
only been realigned. Every named test passed without a fault.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed (15)
     - m01, m02, m07, m08, m11, m12, m13, m17, m20, m21, m22, m25, m28, m29,
       m30
   * - survived (14)
     - m03, m04, m05, m06, m09, m10, m14, m15, m16, m18, m19, m23, m24, m26
   * - not run (1)
     - m27, whose line in the directory was rewritten after the draw

We then ran some survivors against other tests in the same mutant copies.
Every test named below as catching a fault failed on the mutant and passed
without it. The rows now name that test.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Why it survived the first run
     - Test that catches it
   * - m04
     - CLEAR sets the directory full flag
     - the named test never clears
     - ``match_repeat_s1``
   * - m06
     - FIFO write pointer set to all ones by CLEAR
     - the named test never clears
     - ``match_repeat_s1``
   * - m14
     - ``TXN_EMPTY`` read through a logical not
     - the named test reads no counters
     - ``top_apb``
   * - m16, m26
     - AXI ``awburst`` 2 and ``awsize`` 5
     - the named test writes no trace
     - ``top_trace_basic_s1``
   * - m23
     - CLEAR drives an all-ones event from the engine
     - the named test never clears
     - ``match_repeat_s1``
   * - m24
     - CLEAR sets the dictionary's used count to all ones
     - the named test never clears
     - ``dict_unit_clear``

Closing the survivors
~~~~~~~~~~~~~~~~~~~~~

Each remaining survivor got a new check, a proof or a waiver. The new checks
were first run against a mutant copy built by hand, where each failed, and
against the RTL, where each passed.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Outcome
   * - m03
     - sweep ends on ``cancel_q && cancel_i`` after a record
     - killed by ``sweep_unit_cancel_s1``. The new sweep unit testbench
       (``dv/unit/sweep``) answers the four read ports after zero to two wait
       cycles, compares every record with its own expected sequence and
       cancels 40 sweeps of dense tables at random points. At most one
       record may be taken after the cancel. The mutant lets the sweep run on
       to the next invalid entry.
   * - m09
     - trace arbiter never records that it took an event record
     - killed by ``trace_unit_alternate_s1``. The new trace writer unit
       testbench (``dv/unit/trace``) keeps the event source non-empty while
       400 sweep records wait, and fails when a second event record is taken
       ahead of a waiting sweep record. It also checks every written beat
       against the order in which records were taken. The mutant starves the
       sweep.
   * - m15
     - transition recorder busy ignores its pipeline stages
     - killed by ``trans_unit_random``. The transition recorder's unit
       testbench now holds ``idle_o`` low for the five edges after it drives
       a valid slot, in every test.
   * - m10
     - CLEAR sets every ring ``lost`` flag
     - equivalent. ``python3 dv/mutants/prove.py m10`` builds a miter of the
       ring and its faulted copy, both started in reset with the word banks
       cut at their pins, and SymbiYosys (abc pdr) proves ``lost_o``,
       ``recv_o``, ``rd_gnt_o`` and ``busy_o`` equal. ``lost_q`` feeds only
       ``lost_o``, so ``rd_tokens_o`` is left out. The same miter fails at
       step 5 when ``lost_q[seq_q] <= 1'b1`` is changed to ``1'b0``.
   * - m18
     - directory compare target defaults to all ones
     - equivalent. ``python3 dv/mutants/prove.py m18`` reads the directory
       and its faulted copy into Yosys, with the RAMs as black boxes, matches
       them by name with ``equiv_make`` and proves every matched signal with
       ``equiv_simple`` and ``equiv_induct`` (about three minutes).
       ``tgt_index`` is left out of the match, because it reaches ``job_o``
       only through ``any_hit``, and every hit sets it. The same script leaves
       five signals unproven and fails when the stash target index is moved
       by one. An eqy run of the same pair was stopped after 20 minutes, still
       splitting the design into partitions.
   * - m05
     - dictionary stage-4 ``first`` resets to 1
     - equivalent. ``python3 dv/mutants/prove.py m05`` runs the same passes
       on ``gz_dict_run``, the dictionary's stages 4 to 8 (a few seconds). ``s4_first_q`` and ``s4_cls``
       are left out of the match, because they differ while stage 4 holds no
       slot, and every reader of them is gated by ``s4_sample``. The RAMs that
       ``equiv_make`` shares between the two copies are cut into free inputs
       for the induction. The same script fails when ``s4_first_q`` is loaded
       with ``s3_first_i || s3_same_i``.
   * - m19
     - ``prdata_o`` all ones outside a read access
     - waived. APB4 defines PRDATA only during a read transfer, and the
       specification gives no value outside one.
   * - m27
     - rounding of ``rec_end_word`` to a ring word
     - line gone. The line was rewritten as ``rec_end_word_next``, over two
       lines, when the decision path was shortened after the draw.

The proofs are set up in ``dv/mutants/ID/`` and run by
``dv/mutants/prove.py``, which applies the row's fault to a copy under
``build/mutants/proofs/``. A time-out, an error or an unknown result is
reported as no proof. eqy was tried first and did not serve. On the ring it
proved 371 of 372 partitions, but its sequential strategy starts both copies
from any state rather than from reset, so the ``lost_q`` partition fails. On
the directory it was still splitting the design into partitions after 20
minutes. A SymbiYosys miter (m10) and the Yosys equivalence passes (m05,
m18) were used instead.

Latest run
~~~~~~~~~~

``python3 scripts/mutants.py run --units
common,comp,sweep,match,dict,trace,trans,top,regs --record`` ran every row
on the working tree that holds these tests and passed. Every named test
passed without a fault. The mutant step of the last ``make ci`` ran after the
dictionary, matcher engine and register file were split and several paths were
retimed. It followed each row to its line, in the new files where the line
moved, and gave the same results.

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed (25)
     - m01, m02, m03, m04, m06, m07, m08, m09, m11, m12, m13, m14, m15, m16,
       m17, m20, m21, m22, m23, m24, m25, m26, m28, m29, m30
   * - survived, proved equivalent (3)
     - m05, m10, m18
   * - survived, waived (1)
     - m19
   * - not run (1)
     - m27, line gone

Every unit with rows (common, comp, sweep, match, dict, trace, trans, top and
regs) now has each row killed, proved equivalent, waived or gone, so each
can join ``MUTANT_UNITS``.

Later draws
~~~~~~~~~~~

Later draws took lines changed since a given commit only
(``--changed-since``): m31 to m36 over the record stream, m37 and m38 over
the compressor queue's new entry enables, and m39 to m43 over the event
pop, the SWEEP_CTRL check and the ``pslverr_o`` reset term. Each draw was
committed before its rows ran. The mutant step of the last ``make ci`` ran
all 43 rows:

.. list-table::
   :header-rows: 1

   * - Result
     - Rows
   * - killed (34)
     - m01, m03, m04, m06 to m09, m11 to m17, m20 to m26, m28 to m30, m32,
       m35 to m43
   * - survived, proved equivalent (5)
     - m05, m10, m18, m31, m34
   * - survived, waived (1)
     - m19
   * - not run (3)
     - m02, m27 and m33, line gone. m33's watermark line was rewritten when
       the watermark was held off until the restart.

Netlist checks
--------------

The netlist checks belong to a release and run outside ``make ci``.

- ``make gatesim`` runs the synthesized netlist with the ASAP7 cell models,
  four-state and from unknown register values, in the simulator. It runs the
  top-level tests ``txn_back_to_back`` and ``txn_gap`` with their own checks
  (``dv/gate/tests.txt``), and ``gate_reset_x``: the reset is held for four
  cycles, then ``trig_o``, ``irq_o``, ``pready_o``, ``pslverr_o``,
  ``m_axi_awvalid_o``, ``m_axi_wvalid_o`` and ``m_axi_bready_o`` must be known
  in each of the 16 cycles after its release. Cell timing is off, and the
  cell models are those of the typical corner.
- ``make equiv`` proves the synthesized netlist (``equiv-synth``) and the
  routed netlist of ``make pnr`` (``equiv-routed``) equal to the RTL, with the
  SRAM macros compared at their pins. Only a proof passes. Glitches on the
  reset tree are not checked.

A planted fault (one inverter on ``prdata_o[0]`` replaced by a buffer, in a
copy of the netlist) failed both the equivalence check and ``gate_txn_gap``.
A copy of the reset test that never drives ``rst_ni`` failed with 96 unknown
outputs.
