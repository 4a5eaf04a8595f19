Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who had only the requirements and the plan. They worked concrete cases
through it and recomputed its budgets. A second review of the plan added the
cases C1 to C5. Each finding below held for the plan as it was then. The
table gives the failing case, its severity, the fix now in the design (or the
reason for none) and the test that covers it, named as in
``dv/tests/tests.txt``. Each test also runs in the simulator under the same
name with ``_sim`` added.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Random keys into a plain 4 x 256 x 4 d-left transition table fail
       their first insert at about 86% fill on average (78.7% worst of 400
       trials), short of the 90% target. The dictionary and directory fail
       near 88% and 87%.
     - serious
     - Every d-left table has a fully associative stash searched in the same
       cycle: 32 entries for transitions, 16 for the dictionary and the
       directory.
     - ``top_fill_s1`` to ``top_fill_s4`` (prints both figures)
   * - R2
     - With 8-token chunks and a chunk-aligned head the pool holds only 1,024
       short transactions while directory ways sit empty.
     - serious
     - 4-token chunks, 2,048 of them, with 11-bit heads and links.
     - ``top_txn_pool2048``, ``match_fill_s1``
   * - R3
     - A new transaction X, a short idle gap, then X again: the second close
       reads the directory row before the first store writes it, so X is
       stored twice with two triggers.
     - serious
     - A reservation CAM keeps each entry until its row write is older than
       the lookup pipeline, and closes in flight compare with each other.
     - ``top_txn_gap``, ``match_repeat_s1``
   * - R4
     - With a narrow signature, X and Y collide. Y fails its compare against
       X and is stored, and later Y closes can be stored again. A trigger
       raised at store time would also miss the 16-cycle point.
     - serious
     - On a failed compare the engine looks the signature up again and
       compares against every entry with it, storing only if all fail. The
       late store writes a flagged record and raises the interrupt, never
       ``trig_o``.
     - ``top_txn_collide`` (narrow signature), ``match_collide_s1``
   * - R5
     - P A A A Q with A to A unable to insert: the overflow counter adds the
       run length instead of the self-loop occurrences, so counts plus
       overflow exceed samples minus one.
     - serious
     - A failed self-loop adds one per run-start and continuation sample.
     - ``top_corner`` (failed self-loops after the table fills),
       ``trans_unit_fill``
   * - R6
     - Dictionary full, samples K U U V W K K with U, V, W unknown: runs
       classified by vector make (O, O) both a self-loop and a change key,
       and a stale write-back lands over a newer count.
     - serious
     - Runs are defined on state IDs; a change key never has equal IDs
       (asserted); a pending write-back retires when any count write hits
       its index.
     - ``top_corner`` (dictionary full, unknown states mixed with
       repeats)
   * - R7
     - A runaway cut inside a symbol leaves no signature snapshot that
       matches the stored tokens, and a failed partial block match can
       release up to 15 symbols at once.
     - serious
     - The cut falls on the last symbol boundary at or before 256 tokens.
       The compressor decides the cut before it commits each symbol, so the
       signature register at the cut covers exactly the stored symbols and
       no per-symbol snapshots are needed.
     - ``top_txn_runaway``, ``comp_directed``
   * - R8
     - Reset during a burst with the interconnect not reset: stale responses
       underflow the outstanding count or set a false error.
     - serious
     - The specification requires the AXI subordinate to be reset with the
       block; DISARM and the trace-idle bit give a graceful stop.
     - ``top_reset_axi_s1``, ``top_reset_axi_s2``
   * - R9
     - Bursts k to k+2 outstanding and B(k) is SLVERR: software reads stale
       data or later records vanish uncounted.
     - serious
     - The visible write pointer advances only across contiguous OKAY
       bursts; later outstanding bursts count as failed and lost; the
       address rewinds to the first failed burst.
     - ``top_trace_error_mid_s1``, ``top_trace_error_mid_s2``
   * - R10
     - A B A B chatter makes every sample a change, so a sweep or table read
       started during it never advances; sweep reads also missed live run
       counts.
     - minor
     - Reads and sweeps use a second copy of the per-sample key and count
       memories, and forward live counts (see C2).
     - ``top_reads_chatter``, ``top_sweep_live_s1``
   * - R11
     - The 8-bit directory length field cannot hold 256.
     - minor
     - The field stores length minus one.
     - ``top_txn_runaway`` (a runaway of exactly 256 tokens)
   * - R12
     - A late collision record and a sample record reach the one-port event
       FIFO in the same cycle.
     - minor
     - A holding register takes the late record; the sample record is
       written first.
     - ``trig_unit`` (holding register against sample records every
       cycle)
   * - R13
     - I B B with C = 2: B is learned on its second sample and closes a
       transaction with no symbols.
     - minor
     - Empty transactions are discarded and counted.
     - ``top_txn_c2``, ``comp_directed``
   * - R14
     - A directory row in one-port memory without a write mask: an insert
       from a stale row read wipes a neighbour way.
     - minor
     - One one-port macro per bank and way, so an insert writes one way.
     - ``top_txn_sameset``, ``match_same_set_s1``
   * - C1
     - Two new transactions close just before DISARM. DRAINING ends once the
       sample pipeline is empty while their stores are still queued, so a
       sweep reads a reserved entry without its tokens, or CLEAR empties the
       table and the store then writes into it.
     - serious
     - DRAINING (and the way into HALTED) ends only when the idle detector,
       compressor, token ring, job queue and matcher engine are empty.
     - ``top_txn_drain``
   * - C2
     - A B A B chatter for hours: the dictionary key memories are read on
       every sample, and with probability 15/16 some transition key half is
       read on every cycle, so state and transition sweeps and table reads
       stall for as long as the chatter lasts.
     - serious
     - A second copy of the per-sample key and count memories, written with
       the first, serves only reads and sweeps, so a read completes within a
       fixed bound in any traffic.
     - ``top_reads_chatter``, ``top_sweep_live_s1``
   * - C3
     - After an error, software clears it while older bursts with other IDs
       are still outstanding. New bursts reuse their slots and an old burst
       can land after a new one, so counted-lost records reappear and new
       records vanish.
     - serious
     - Writing resumes only when the error is cleared and every burst issued
       before the stop has finished its data and returned its response.
     - ``top_trace_err_resume_s1``, ``top_trace_err_resume_s2``
   * - C4
     - A runaway whose 256 tokens equal a stored complete transaction hits
       its signature, queues a compare that fails on the runaway flag and is
       stored late, so the new transaction never triggers.
     - serious
     - The runaway flag is part of the key in the directory lookup, the
       reservation CAM, the in-flight compare and the engine's repeated
       lookup.
     - ``top_txn_runaway_key``
   * - C5
     - An idle and an active vector both fold into the overflow ID: I I I X B
       J gives one symbol (2047, 4) that starts inside the idle gap, so the
       same transaction is stored again for every idle length, and in J A X
       I the last symbol is lost.
     - serious
     - For the idle detector and compressor a run also ends where the idle
       match changes; the transition recorder keeps runs on state IDs.
     - ``top_txn_ovf_idle``

Changes for timing closure
--------------------------

Closing 320 MHz after layout moved logic across registers in several units.
We list each change with what it does at the ports and the check that was run
on it. These changes were checked by their designers and by the tests named
here. They did not get a review by reviewers outside the change.

.. list-table::
   :header-rows: 1
   :widths: 4 40 20 36

   * - #
     - Change
     - Seen at the ports
     - Checked by
   * - T1
     - The matcher engine's main context issues from its own step readiness,
       and the collision search (now ``gz_match_coll``) only gates its
       position, step and queue registers at the end.
     - no change
     - an equivalence proof of the old engine against the new engine with
       ``gz_match_coll``, registers matched by name, count RAM replaced by one
       model in both; ``match_*``, ``top_txn_*``
   * - T2
     - The engine's count operations wait in a four-slot shift queue whose
       head is a register, and the forwarding match of the next head is
       registered a cycle ahead.
     - no change
     - old and new engine side by side on random inputs, every output
       compared each cycle; ``a_op_fwd``; ``match_*``, ``top_txn_*``
   * - T3
     - The dictionary's valid bits are set one cycle after the insert, from
       a registered way decode. Lookups add the pending insert back and the
       read port takes a valid bit one cycle after its RAM read.
     - no change
     - old and new dictionary side by side on random inputs, every output
       compared each cycle; ``dict_unit_*``, ``top_fill_*``,
       ``top_chatter_10k``
   * - T4
     - The token ring's and the directory's ring checks split positions at
       the 4,096-token ring size, so no 32-bit subtraction waits for the tail.
       The transition key store registers its stage-7 patch compares and its
       read-forward compare a cycle early.
     - no change
     - an equivalence proof of each changed module against its previous
       version, all outputs and RAM pins compared; ``match_*``,
       ``trans_unit_*``, ``top_txn_*``, ``top_sweep_*``
   * - T5
     - ``TRACE_STATUS.full`` is registered in the register file, and the APB
       address is registered in the setup phase.
     - ``TRACE_STATUS.full`` reads its value of the cycle before the access
       phase
     - ``regs_unit`` (both rules), ``top_trace_*``
   * - T6
     - The trace writer registers its free-space, buffer-end and 4 KB bounds
       and the next burst address a cycle ahead of an issue, and registers the
       AXI write address.
     - no burst in the cycle in which a ``TRACE_RDPTR`` write takes effect or
       in the cycle after
     - the trace writer's proofs (``p_aw_space`` is new: no burst reaches the
       16 bytes before the read pointer, with software that may move the
       pointer to any aligned offset); ``trace_unit_*``, ``top_trace_*``
   * - T7
     - The 64-bit timestamp counts in two halves with the carry into the
       upper half decided a cycle early.
     - no change
     - ``a_stamp_step`` and ``a_stamp_carry`` in every test; the carry into
       the upper half is not reached in simulation
   * - T8
     - The transition key store decoded its write way from one register into
       the write masks of all 32 key macros, a net of 384 pins that met timing
       only with a 4 um macro halo. Each bank now loads a one-hot mask
       register of its own from the stage-7 write, in the cycle that loads the
       write register, so each mask net stays within one bank (96 pins).
       The old net was a layout risk, not a fault at the ports.
     - no change
     - ``a_wr_mask`` (the mask equals the old decode whenever the bank
       writes) in every test; ``trans_unit_*``, all ``top_*`` tests; the
       synthesized netlist proved equal to the RTL; ``make pnr`` with a 2 um
       halo
   * - T9
     - The ports were timed against the ideal clock, while the block's own
       tree reaches its registers about 500 ps later at the slow corner, so
       the 50 ps minimum input delay drew 14,407 hold buffers. The ports are
       now timed against a virtual clock with the block's insertion delay as
       source latency, as in a balanced chip tree. The buffers cost area and
       power only, and no fault at the ports was seen.
     - port budgets now assume sending and receiving registers clocked
       500 ps after the clock port at the slow corner; input hold is
       launched at the reset synchronizer's clock pin, so each corner times
       it on its own tree; outputs keep 120 ps of extra hold margin for the
       repair
     - ``make synth`` and ``make pnr`` on the release 1.0 tree and on this
       one, with the hold buffer counts and WC and BC slacks in the README

Model and test gaps
-------------------

We compared the reference model and the top-level tests with the
specification after the timing changes. The cases below were found that way,
not by reviewers outside the work. The RTL did not change for them.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A colliding close queued behind a long compare, then a new signature
       in the same burst. The model placed the late store at its close, ahead
       of the new STORE, while the design places it when the engine reaches
       it. Directory indexes and head chunks then differ, and the model did
       not compare head chunks after any late store.
     - moderate
     - The specification states the order (Collisions and late stores). The
       model holds late stores until the engine reaches them and compares
       every head chunk. With the old order the new test fails on the first
       directory entry.
     - ``top_txn_late_order_s1``, ``top_txn_late_order_s2``
   * - V2
     - ``TRACE_BASE`` and ``TRACE_SIZE`` written after a disable while bursts
       are still out. The model took the writes.
     - minor
     - The model refuses them while a burst is in flight at the ports.
     - ``top_trace_base_busy_s1``
   * - V3
     - ``TRACE_ERR_CLR`` while the writer is disabled with records waiting
       was specified but not run.
     - moderate
     - New test. Seed 1 failed at first: an AW started in the cycle after
       an error response, where the specification gave no cycle for the
       stop. The specification now stops new bursts at the edge that takes
       the error response, and the writer follows it.
     - ``top_trace_clr_disabled_s1``, ``top_trace_clr_disabled_s2``,
       ``top_trace_err_stop_s1``, ``top_trace_err_stop_s2``
   * - V4
     - A write of 1 to ``TRACE_CTRL.enable`` while it is set was specified
       but not run.
     - minor
     - New test. Every burst must continue where the last one ended.
     - ``top_trace_enable_again_s1``
   * - V5
     - No burst in the two cycles after a ``TRACE_RDPTR`` write was checked
       only inside the trace writer, not at the ports.
     - minor
     - The monitor checks every AW start against the write edges. Seeds
       that reached an AW in the first cycle after the write edge showed
       that the specification's rule named the wrong cycles: a burst is
       decided a cycle before its AW, from the old pointer. The
       specification now says that no AW rises in the second or third
       cycle after the write edge, and the monitor checks that.
     - ``top_trace_rdptr_gap_s1``, ``top_trace_rdptr_gap_s2``,
       ``top_trace_rdptr_gap_s10``
   * - V6
     - The top-level model did not compare ``TRACE_STATUS``, so the late
       ``full`` flag was checked only in the register unit test.
     - minor
     - Every read is compared on the bits the model can time from the AXI
       handshakes (see the known issues).
     - every ``top_trace_*`` test
