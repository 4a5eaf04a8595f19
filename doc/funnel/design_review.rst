Trace funnel design review
==========================

The plan of the trace funnel was reviewed before any of its
RTL was written. Each row is a case in which the planned behaviour lost or
misplaced an entry or a trigger, and the fix is the rule that the interface
specification now states. Every fix has a directed test at the top level,
except F5, which needs two funnels and is a system test. Where a proof of
``make funnel-formal`` states the rule, it is named beside the test.

.. list-table::
   :header-rows: 1

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test
   * - F1
     - Records in the skid buffers when a capture stops were neither written
       before STOP nor counted.
     - serious
     - A record counts as taken when it is granted. Skid contents stay where
       they are and are written after the next START, marked old.
     - ``top_review_f1``, proof ``path:prove``
   * - F2
     - The capture trigger's record waited for its round-robin turn behind a
       queued TRIGGER record, so with ``POST_COUNT`` 0 it could land after
       STOP.
     - serious
     - The capture record has its own register and is written ahead of
       every requester.
     - ``top_review_f2``, proof ``buf:post``
   * - F3
     - The record of an event after the stop was written before START of the
       next capture.
     - serious
     - Events while DISARMED or STOPPED write no record, the queue is
       emptied, and START comes from its own register.
     - ``top_review_f3``
   * - F4
     - In FIFO mode with stop-when-full, a full buffer had no room for the
       capture record.
     - serious
     - Two entries are kept free until the capture record is granted, and
       one after it.
     - ``top_review_f4``, proof ``buf:full``
   * - F5
     - Two funnels connected in a loop passed a trigger round forever.
     - serious
     - Cascades form a tree, and events from ``halt_i`` never raise
       ``trig_o``.
     - ``sys_tree_f5``, proofs ``cti:prove`` and ``cti_top:prove``
   * - F6
     - After ARM the read pointer still pointed into the previous capture.
     - minor
     - ARM clears ``BUF_RDPTR``.
     - ``top_review_f6``
   * - F7
     - The rate of the trigger-record queue was not stated, and lost records
       were not visible.
     - minor
     - The queue is one round-robin requester with ``Inputs`` + 4 places,
       and every lost record is counted in ``TRIG_REC_LOST``.
     - ``top_review_f7``
   * - F8
     - The input enables were shadow registers, so an input could not be
       stopped during a capture.
     - minor
     - ``INPUT_EN`` acts at once, on ``src_ready_o`` only, and records
       already in a skid buffer are still written.
     - ``top_review_f8``
