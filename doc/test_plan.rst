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

Top-level checks
----------------

The scoreboard compares, against the model:

- ``trig_o`` on every cycle, and independently that every rise is exactly 16
  edges after the sampling edge of a triggering sample;
- every event record popped from the FIFO;
- every valid state and transition entry read back through TBL_READ after
  DISARM, with the counters;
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
   * - ``smoke``
     - end-to-end path from the bus to APB readout
   * - ``random``
     - protocol-like traffic with random configuration, gaps, acknowledge
       delays and several arms
   * - ``chatter_10k``
     - a state change on every cycle for 10,000 cycles with no count lost
   * - ``trigger_latency``
     - the 16-cycle trigger point on every trigger
   * - ``fill``
     - transition fill at the first insert failure on random keys (R1), and
       the dictionary's figure
   * - ``corner``
     - a count preloaded below saturation as a change and a self-loop, the
       dictionary filled then unknown states mixed with repeats (R6), failed
       self-loops (R5), forbidden and required preloads, keys crafted to fill
       one set in every bank
   * - ``reads_chatter``
     - table reads complete within their bound under A B A B chatter (R10,
       C2)
   * - ``reset``
     - reset alone in mid-traffic, then an APB access and a sample in the
       first cycle after reset
   * - ``apb``
     - reset values, PSLVERR cases, strobes, W1C and the LO/HI latch

Cases for parts not built at the top level
------------------------------------------

These are in the plan so the top-level tests grow with the units.

- ``drain_txn`` (C1): new transactions of 256 and 4 tokens close just before
  DISARM; STATUS must stay DRAINING until both stores are complete; a CLEAR
  issued as soon as DISARMED leaves an empty directory, and the next arm sees
  both as new.
- ``trace_err_resume`` (C3): four bursts outstanding with different IDs, the
  first answered SLVERR, the error cleared at once while the others are still
  outstanding, and the subordinate model applies writes out of issue order;
  no new burst may be issued before every old response is back.
- ``txn_runaway_key`` (C4): a 256-token transaction returns to idle, then the
  same symbols followed by one more; the second must trigger as new and be
  stored as a runaway entry.
- ``txn_ovf_idle`` (C5): with the dictionary full, I I I X B J repeated with
  idle gaps of different lengths stores one transaction; J A X I stores A X.
- ``txn_back_to_back``, ``txn_runaway``, ``txn_learn_mid``, ``txn_gap``,
  ``txn_collide``, ``txn_pool2048``, ``txn_drops``, ``txn_sameset``: the
  transaction cases of R2, R3, R4, R7, R11, R13 and R14 at the top level.
- ``trace_*`` and ``sweep_*``: reset in mid-burst and mid-sweep (R8), an
  error on a middle burst (R9), sweeps during chatter and runs (R10).
