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
   * - ``top_trace_basic``, ``top_trace_wrap``
     - records in memory against the model, wrap, full buffer and drops
   * - ``top_trace_error_mid``
     - an error on a middle burst with others outstanding (R9)
   * - ``top_trace_err_resume``
     - resume only after every old response (C3)
   * - ``top_sweep_states``, ``top_sweep_trans``, ``top_sweep_live``,
       ``top_sweep_cancel``
     - every table swept in full, sweeps while monitoring (R10, C2), cancel
   * - ``top_reset_axi``
     - reset in mid-burst and mid-sweep with errors under backpressure, then
       an access on every port in the first cycle after reset (R8)

Unit tests
----------

The unit testbenches drive one unit against a behavioural model of their
own: ``trans_unit_*`` (merge buffer, run register, write-back, stash,
saturation), ``dict_unit_*``, ``comp_*`` (compression rules, window, every
depth, runaway cuts, narrow signature), ``match_*`` (job queue, engine,
collisions, drops, arbitration), ``trig_unit`` and ``regs_unit``. The model
itself has a self-test with two replays in Python (``dv/model``), run first
by ``make test``.
