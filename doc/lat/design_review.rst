Design review
=============

The plan was reviewed before design work by a reviewer who had no part in it
and who had only the requirements and the plan. The reviewer worked concrete
cases through it (handshakes that meet on one ID or slot, full tables,
errors and resets in mid-operation) and reported the faults that could be
shown, each with its failing case. Each finding below held for the plan as
it was then. The table gives the failing case, its severity, the fix now in
the design and the tests that cover it, named as in
``dv/lat/tests/tests.txt``. Most tests also run in the simulator under the
same name with ``_sim`` added.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Table full. At one edge ``rsp0`` DONE retires slot 5 and a request for
       a new ID arrives. A free-slot choice that sees only earlier edges
       makes the request untracked: a false full source, a lost latency and
       slot 5 left idle. It hits every request of the full-table throughput
       test.
     - serious
     - The free vector includes the final-response retirements of the same
       edge. The new payload is written after the retiring response's read.
     - ``top_review_l1``, ``top_review_l1_narrow``, ``top_throughput``, ``table_full``, ``table_throughput``
   * - L2
     - A bare untracked counter. A PROGRESS beat for an untracked ID raises a
       false orphan. A real orphan is absorbed as unmatched and the
       untracked ID's own DONE then raises an orphan. An untracked DONE
       inside the settle window leaves the counter stuck and hides later
       orphans.
     - serious
     - An untracked set with one flop per ID, checked before the settle and
       orphan rules. A request on a set ID is a duplicate.
     - ``top_review_l2``, ``top_review_l2_narrow``, ``table_untracked``
   * - L3
     - Per-class outstanding counts gated by ARMED. Ten reads allocated while
       disarmed and completed after ARM drive the count below zero (a false
       limit source) or clamp it (a missed credit violation). CLEAR and halt
       do the same.
     - serious
     - Outstanding counts are table state, updated in every run state and
       never zeroed by CLEAR. CLEAR loads the high-water mark from the
       current count.
     - ``top_review_l3``, ``stats_random_s1``, ``stats_clear_s1``
   * - L4
     - One generation bit per slot. The scanner reads slot 0 (A, overdue). A
       retires, B allocates, B retires and C allocates before the decision
       lands. The bit matches again, so C is reported with A's age and C's
       own timeout is later suppressed.
     - serious
     - Every allocation, takeover or retirement cancels the scanner's
       compares of that slot in flight. The reported mark clears on
       allocation and takeover.
     - ``top_review_l4``, ``top_review_l4_small``, ``scan_l4``
   * - L5
     - Histogram RAMs busy with a read-modify-write every cycle on
       alternating bins leave no port for an APB bin read, which would hang
       or steal a completion, or for CLEAR, whose stale write-backs also land
       after it.
     - serious
     - A second copy of each histogram RAM serves reads. Per-bin valid flops
       give a one-cycle CLEAR that also zeroes the read-modify-write stages
       and merge buffers.
     - ``top_review_l5``, ``hist_clear_s1``, ``hist_mix_s1``
   * - L6
     - APB slot reads taking priority over the scanner's RAM port stretch a
       pass to about 512 cycles, past the ``Slots`` + 8 bound.
     - moderate
     - Slot reads are served from the scanner's stream when it passes the
       slot.
     - ``top_review_l6``, ``top_review_l6_small``, ``scan_reads``
   * - L7
     - ERROR responses that are also slow on both channels, with request and
       timeout sources, give up to seven records a cycle into a FIFO that
       takes one, so records drop with the FIFO nearly empty.
     - serious
     - One record per handshake with all its source bits, and a 256-record
       FIFO in four banks that takes four records a cycle.
     - ``top_review_l7``, ``trig_full``
   * - L8
     - A duplicate takeover needs the old slot's class for the per-class
       counts while both response copies and the scanner copy are busy.
     - moderate
     - The class of each slot is also held in flops.
     - ``top_review_l8``, ``top_review_l8_small``, ``table_takeover``
   * - L9
     - Two final responses to one ID at one edge both retire the slot: two
       completions and no orphan.
     - serious
     - Within an edge ``rsp0`` takes effect before ``rsp1`` and the
       request, so the second final response finds the ID gone.
     - ``top_review_l9``, ``top_review_l9_small``, ``table_same_final``

Changes after the review
------------------------

These came up in verification, in the protocol models and in synthesis.
They were checked by the named tests and runs, not reviewed by anyone
outside the change. The protocol models' own findings are listed in the
specification, section Protocol models.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 30 20

   * - #
     - Case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A CLEAR while the trigger is busy and the FIFO full: merges and drops
       of handshakes at or before the CLEAR edge, which land up to 8 edges
       after it, were counted in ``TRIG_MERGED`` and ``EVT_DROPS``.
     - moderate
     - The event unit keeps the last 8 CLEAR edges and leaves those
       increments out, as for every other block counter.
     - ``top_clear_inflight``, ``top_random_s2``, ``trig_random_s1``
   * - D2
     - The wait-state assertion of the register file sampled ``pready_o``
       low at the edge that ends reset in four-state runs, because
       ``disable iff`` sees the reset already released.
     - minor (assertion only)
     - The assertion samples the reset as well.
     - every ``top_*_sim`` run
   * - D3
     - Synthesis at 320 MHz: the histogram's merge select and saturating
       increment missed by 27 ps in one stage.
     - moderate
     - The merge selects are decided a stage early, and the increment's
       carry is a log-depth prefix AND.
     - ``hist_*``, ``make lat-synth``
   * - D4
     - A response on ``rsp1`` with its own final on ``rsp0`` at one edge, a
       slot event at the scanner's payload-write edge, and a slot event at
       the SLOT_READ command edge.
     - moderate
     - Settled in the specification (Where requests meet, Age scanner and
       timeouts, Slot reads); the design already cancelled these cases.
     - ``top_model_*``
