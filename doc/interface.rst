Guzheng-ELA interface specification
===================================

Guzheng-ELA cuts a 64-bit state vector from a 256-bit debug bus on every clock,
maps it to a state ID, and counts states, transitions between state IDs and
compressed transactions between idle states. It raises ``trig_o`` exactly 16
cycles after any sample that is new or forbidden, records timestamped events,
and writes them with table dumps into a circular buffer over AXI4 or onto a
record stream. This note
is what the ports and registers show. It is written to verify from: every rule
that a test or the reference model needs is given here once.

The method follows "Hardware Debugging Method Based on Signal Transitions
and Transactions" (section II.B for the transition recorder, the compression
procedure and linked-list transaction storage, section II.C for the idle
state detector). Its CAM, bus and visualizer are not part of this block.

All ports are synchronous to ``clk_i``. There is one clock and one reset.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 320 MHz target
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released through a two-flop synchronizer
   * - ``dbg_data_i``
     - in
     - 256
     - debug bus, 32 byte lanes
   * - ``dbg_valid_i``
     - in
     - 1
     - sample valid
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 completer
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - ``pprot_i`` is ignored
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - level interrupt
   * - ``m_axi_aw*``
     - out/in
     -
     - id (4), addr (``AxiAddrW``, 48 by default), len, size, burst, lock,
       cache, prot, qos, valid, ready
   * - ``m_axi_w*``
     - out/in
     -
     - data (128), strb (16), last, valid, ready
   * - ``m_axi_b*``
     - in/out
     -
     - id, resp, valid, ready
   * - ``rec_valid_o``, ``rec_ready_i``
     - out, in
     - 1
     - record stream handshake, see Record stream
   * - ``rec_data_o``
     - out
     - 128
     - record presented on the stream
   * - ``trig_o``
     - out
     - 1
     - trigger out, four-phase with ``trig_ack_i``
   * - ``trig_ack_i``
     - in
     - 1
     - trigger acknowledge
   * - ``halt_i``
     - in
     - 1
     - halt request from the cross-trigger network

Reset
-----

``rst_ni`` resets the whole block, which is one clock domain. The block stays
in reset until the second rising edge of ``clk_i`` at which ``rst_ni`` is
sampled high. We call that edge the end of reset.

While in reset ``pready_o``, ``pslverr_o``, ``irq_o``, ``trig_o``,
``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o`` and
``rec_valid_o`` are low and samples are ignored. A reset discards the records
held for the stream, and the trace destination is memory again. After reset the block is DISARMED, every table is empty,
every counter and status bit is zero, the registers hold their reset values
and the timestamp is zero in the first cycle after the end of reset.

In the first cycle after the end of reset an APB transfer completes normally
(``pready_o`` is high), and a sample with ``dbg_valid_i`` high is counted as
an unarmed sample.

The block cannot know how much of a burst the interconnect holds when it is
reset. The AXI subordinate side must therefore be reset together with this
block. The graceful stop before a reset is DISARM, then waiting for
``TRACE_STATUS.idle``.

Run control
-----------

The block is in one of four run states, shown in ``STATUS.state``.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - DISARMED
     - 0
     - no sample is recorded, tables can be cleared, preloaded and read
   * - ARMED
     - 1
     - every valid sample is recorded
   * - DRAINING
     - 2
     - samples already taken are finishing, no new sample is recorded
   * - HALTED
     - 3
     - as DISARMED, entered by ``halt_i``

A sample is taken (armed) at a rising edge of ``clk_i`` at which
``dbg_valid_i`` is high and the run state held before that edge is ARMED. We
call that edge the sampling edge. Samples at other edges with
``dbg_valid_i`` high are counted in ``UNARMED`` and otherwise ignored.

Commands are written to ``CMD``, one bit per write. A write of zero does
nothing. A write with more than one bit set or with a bit above 8, or a
command in a state that does not allow it, is refused: nothing happens,
``ERROR.cmd_refused`` and ``IRQ_STATUS.cmd_err`` are set. The APB transfer
itself completes without ``pslverr_o``. ARM, DISARM, CLEAR, PRELOAD,
TBL_READ and EVT_POP take effect at the edge that completes the write.
SWEEP_START, SWEEP_CANCEL and TRACE_ERR_CLR take effect one cycle later,
which is still before the next APB access can see them.

The shadow registers are LANE_SEL, VEC_MASK, IDLE_VALUE, IDLE_CARE, IDLE_CFG,
COMP_CFG, TRIG_ENABLE and EVT_ENABLE. Every other register takes effect at
once.

.. list-table::
   :header-rows: 1

   * - Command
     - Allowed in
     - Effect
   * - ARM
     - DISARMED, HALTED, no table request busy
     - configuration shadow registers are copied into the active
       configuration and the state becomes ARMED at the edge that completes
       the APB write, so the first sample taken is at the next edge
   * - DISARM
     - ARMED, HALTED
     - ARMED goes to DRAINING at the edge that completes the write; HALTED
       goes to DISARMED at once, without ``IRQ_STATUS.disarmed``
   * - CLEAR
     - DISARMED, HALTED, no table request busy, no sweep busy
     - empties every table and the learned idle table, zeroes the counters at
       0x100 to 0x168 except the timestamp, returns ``POOL_FREE`` to 2048,
       empties the event FIFO and clears the ``STATUS`` full bits and
       ``STATUS.txn_sat``
   * - PRELOAD
     - DISARMED, HALTED, no table request busy, no sweep busy
     - preloads one transition, see Table access
   * - TBL_READ
     - any state, no table request busy
     - reads one table entry by index, see Table access
   * - EVT_POP
     - any state, trace writer disabled, event FIFO not empty
     - moves the oldest event record to ``EVT_DATA0`` to ``EVT_DATA3``, with
       the timing of Event records; on an empty FIFO it is refused and also
       sets ``ERROR.pop_empty``
   * - SWEEP_START
     - any state but DRAINING, no sweep busy, trace writer enabled
     - dumps the table in ``SWEEP_CTRL.table`` through the trace writer
   * - SWEEP_CANCEL
     - sweep busy
     - ends the sweep after the record in flight, from any step of the
       sweep, see Sweep
   * - TRACE_ERR_CLR
     - ``TRACE_STATUS.error`` set
     - clears the trace error, writing resumes as in Trace writer

``halt_i`` is sampled on every edge. When it is high at an edge while the run
state is ARMED, the state becomes DRAINING at that edge and HALTED when the
drain ends. The sample at that edge is taken, because the state before it was
ARMED. ``halt_i`` in other states is ignored.

DRAINING ends, and the state becomes DISARMED (or HALTED), once all of the
following hold in one cycle:

- every sample taken has passed the trigger point and its event record has
  been written to the event FIFO or dropped;
- the run registers of the dictionary and the transition recorder have been
  written back;
- the idle detector and the compressor hold no symbol, the open transaction
  has been abandoned (counted in ``TXN_ABANDON``), and the token ring, the job
  queue and the matcher engine, with its pending writes, are empty.

The last rule means that a table read or sweep started after DISARMED sees
every transaction store complete, and a CLEAR can never meet a store.
``IRQ_STATUS.disarmed`` or ``IRQ_STATUS.halted`` is set when the drain ends.

The tables keep their contents across DISARM and ARM. Each ARM starts a new
sample sequence: the first sample taken after an ARM has no predecessor.

Probe front end
---------------

On the sampling edge the bus is registered. The 64-bit vector is then built
as follows, with the active configuration:

- byte ``i`` (0 to 7) of the raw vector is bus lane ``LANE_SEL[i]``, that is
  ``dbg_data_i[8*LANE_SEL[i] +: 8]``;
- the vector is the raw vector AND ``VEC_MASK``;
- the sample matches the user idle pattern when ``IDLE_CFG.user_idle_en`` is
  set and ``((vector XOR IDLE_VALUE) AND IDLE_CARE) == 0``.

The timestamp is a free-running 64-bit counter that is zero in the first
cycle after the end of reset and increments on every edge. A sample's
timestamp is the counter value in the cycle that ends with its sampling edge.
``TIMESTAMP`` reads the counter.

Identifiers and tables
----------------------

The dictionary, the transition table and the transaction directory share one
d-left organization. Each has four banks probed in parallel, each bank with
its own hash, four ways per set, and a small fully associative stash.

.. list-table::
   :header-rows: 1

   * - Table
     - Key
     - Banks x sets x ways
     - Stash
     - Index of way ``w`` in set ``s`` of bank ``b``
     - Stash index of slot ``k``
   * - Dictionary
     - 64-bit vector
     - 4 x 64 x 4
     - 16
     - ``b*256 + s*4 + w`` (0 to 1023)
     - ``1024 + k``
   * - Transitions
     - ``{from_id, to_id}``, 22 bits, ``from_id`` high
     - 4 x 256 x 4
     - 32
     - ``b*1024 + s*4 + w`` (0 to 4095)
     - ``4096 + k``
   * - Directory
     - 44-bit signature and runaway flag
     - 4 x 128 x 4
     - 16
     - ``b*512 + s*4 + w`` (0 to 2047)
     - ``2048 + k``

Hash
~~~~

Bit ``i`` of the set index in bank ``b`` of table ``t`` is the parity of
``key AND M(t, b, i)``. The mask is ``splitmix64(t*4096 + b*256 + i)``
truncated to the key width, where ``t`` is 1 for the dictionary, 2 for
transitions and 3 for the directory (directory key: the signature only), and
``splitmix64(x)`` is the usual finalizer::

    z = x + 0x9E3779B97F4A7C15          (mod 2^64)
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9
    z = (z ^ (z >> 27)) * 0x94D049BB133111EB
    return z ^ (z >> 31)

Placement
~~~~~~~~~

A lookup hits when a valid entry with the key is in any of the four
candidate sets or in the stash. Keys are never duplicated and entries are
never evicted or moved, so an index stays with its key until CLEAR.

On a miss the key is inserted into the bank whose candidate set holds the
fewest valid entries, the lowest bank on a tie, and into the lowest free way
of that set. When all four candidate sets are full the key goes into the
lowest free stash slot. When the stash is also full the insert fails.

Every lookup sees every earlier insert. A new key that arrives on
consecutive samples is inserted once, by its first sample.

State IDs
~~~~~~~~~

A state ID is 11 bits: the dictionary index (0 to 1023, stash 1024 to 1039),
or the overflow ID 2047. A sample whose vector cannot be inserted gets the
overflow ID. The first failed insert sets ``STATUS.dict_full`` and
``IRQ_STATUS.dict_full``. The directory's first failed insert, at a decision
or at a late store, sets ``STATUS.dir_full`` and ``IRQ_STATUS.dir_full`` the
same way.

State dictionary
----------------

Every taken sample is looked up in the dictionary and inserted when absent.
An insert by a taken sample raises the new-state source. The overflow ID is
never a new state.

Each state ID, the overflow ID included, has a 48-bit count of the taken
samples with that ID. Counts saturate at 2^48-1. The sample whose count
reaches 2^48-1 raises the state-saturation source, once. ``STATE_OVF`` reads
the overflow ID's count.

Transition recorder
-------------------

Runs are defined on state IDs. A run is a maximal sequence of consecutive
taken samples of one arm with equal state ID, the overflow ID included.
Each taken sample is one of:

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Transition key
   * - first
     - first sample taken after ARM
     - none
   * - change
     - ID differs from the previous sample's ID
     - ``{previous ID, ID}``
   * - run start
     - second sample of a run
     - ``{ID, ID}`` (self-loop)
   * - continuation
     - third or later sample of a run
     - ``{ID, ID}`` (self-loop)

A change key never has equal IDs. A change or run-start sample looks its key
up and inserts it when absent. The insert raises the new-transition source
on that sample. A continuation sample adds to the self-loop found by its run
start.

Each transition has a 48-bit count, saturating at 2^48-1, of the samples
that carried its key: one for a change sample, and one for every run-start
and continuation sample of a self-loop, so a run of length ``L`` adds
``L-1`` to its self-loop. The sample whose count reaches 2^48-1 raises the
transition-saturation source, once. Later samples leave the count at 2^48-1
and raise nothing.

When the key of a change sample cannot be inserted, its occurrence is added to
the 48-bit saturating transition-overflow counter (``TRANS_OVF``). When a
self-loop cannot be inserted, every sample of its run after the first adds
one, so the run adds ``L-1``. The first failed insert sets
``STATUS.trans_full`` and ``IRQ_STATUS.trans_full``.

While no count saturates and no count was preloaded, the transition counts
plus ``TRANS_OVF`` equal the sum over all arms of (samples taken in the arm
minus one), and for each state ID the counts of transitions leaving it equal
the samples of that ID that were followed by another sample in the same arm.

Each transition entry has a forbidden flag and a required flag, both zero for
an entry inserted by a sample. A change sample whose key is present with the
forbidden flag raises the forbidden source; a run-start sample whose
self-loop is present and forbidden raises it, once for the run. The required
flag is only stored and read back. Software preloads required transitions
with count zero and looks for zero counts after the run.

Transactions
------------

The idle detector sees run symbols, not samples. For the idle detector and
compressor only, a run also ends where the sample's user idle match changes,
so an idle and an active sample that both fold into the overflow ID never
share a symbol. The transition recorder keeps its runs on state IDs alone.

A sample is idle if it matches the user idle pattern or if its ID is in the
learned idle table (up to eight IDs, read in ``IDLE_ID0`` to ``IDLE_ID7``).
When ``IDLE_CFG.learn_en`` is set, a run that reaches ``IDLE_CFG.threshold``
samples (C, 2 to 1023) while the table has room is learned as idle on that
sample. The overflow ID is never learned. The table is emptied only by CLEAR
and reset.

A transaction opens on the first non-idle sample after an idle sample and
closes on the next idle sample, including a sample that becomes idle by
being learned. A run that becomes idle by learning is never handed to the
compressor, so the closed transaction holds exactly the symbols before it. A
transaction left with no symbol is discarded and counted in ``TXN_EMPTY``.
Samples before the first idle sample after ARM belong to no transaction. The
transaction open at DISARM or halt is abandoned and counted in
``TXN_ABANDON``.

The compressor turns the symbols of a transaction into 16-bit tokens:

.. list-table::
   :header-rows: 1

   * - Token
     - Bits 15:14
     - Payload
   * - state
     - 00
     - bits 10:0 state ID
   * - run
     - 01
     - bits 13:0 extra samples of the state just sent (run length minus one)
   * - block
     - 10
     - bits 13:11 depth minus one (depth 2 to 8), bits 10:0 repeats after
       the first occurrence

A block of depth ``d`` repeats the previous ``d`` symbols; A B C B C B C D
becomes A B C (2,2) D. Detection is greedy, shortest block first, over the
last 16 symbols, with the maximum depth ``COMP_CFG.max_depth``. The exact
compression rules, the run and repeat limits, and the token order are given
in the compressor section, which the transaction work extends.

A transaction that would pass 256 tokens while still open is cut at the last
symbol boundary at or before 256 tokens and flagged runaway. Symbols after the
cut are skipped until the next idle sample. The cut sample is the offending
sample for the new-transaction source.

A transaction is identified by its token content and its runaway flag. The
directory is keyed by a 44-bit signature of its symbols, and every lookup,
reservation compare and chain compare matches the runaway flag together with
the signature, so a runaway never matches a complete transaction with the
same tokens.

At close the matcher looks the signature up and decides:

- miss, and a directory way, enough pool chunks, a job slot and the ring
  segment are all available: the transaction is new. It raises the
  new-transaction source on its closing (or cut) sample and is stored with
  count 1.
- hit: the transaction is compared with the stored one and, when equal, its
  count is incremented. No source is raised.
- anything unavailable, or the token ring overflowed during the transaction:
  the transaction is dropped and counted by reason (``DROP_JOBQ``,
  ``DROP_RING``, ``DROP_DIR``, ``DROP_POOL``). Nothing else changes.

When a compare fails the signatures collided. The matcher then compares with
every stored entry of that signature and stores the transaction only if all
compares fail. Such a late store writes an event record with the late source
and raises ``IRQ_STATUS.late_txn``, but never drives ``trig_o``.

A transaction count that reaches 2^48-1 sets ``STATUS.txn_sat`` and writes an
event record with the transaction-saturation source.

Compressor
~~~~~~~~~~

The compressor takes one run symbol (state ID, run length) at a time and
emits tokens in transaction order, at most one per cycle.

The idle detector and framing act at stage 6, the compressor decides each
symbol at stage 7 and the close record is presented at stage 8. We use the
following notes for the RTL and for the reference model.

Idle detector
^^^^^^^^^^^^^

- ``IDLE_CFG.threshold``, ``IDLE_CFG.learn_en`` and ``COMP_CFG.max_depth``
  are taken at ARM. The register map refuses values outside their ranges,
  so the compressor never sees one.
- Only a run that is not idle is learned: a run of a learned ID or of
  samples that match the user idle pattern never takes a table entry.
- Learned IDs fill ``IDLE_ID0`` first, in the order they are learned. A full
  table stays as it is until CLEAR.
- A run is counted for learning from its first sample, so the sample that
  reaches C is the C-th sample of the run in this arm.

Symbols
^^^^^^^

A symbol is one run of the open transaction, the state ID and the run length
in samples. A symbol ends on the first sample of the next run, which may be
the closing sample. A run longer than 16,384 samples, the longest that a run
token holds, is split: each full 16,384 samples end a symbol, and the rest
starts a new symbol with the same ID. Two symbols are equal when both the ID
and the length are equal.

Compression
^^^^^^^^^^^

``M`` is the active maximum depth. The compressor keeps a region, the symbols
that can still take part in a block. A region starts empty when the
transaction opens and restarts as described below. It has two modes.

- Literal mode. When symbol ``s`` arrives, depths ``d = 2`` to ``M`` are tried
  in increasing order. Depth ``d`` is found when the region, ``s`` included,
  holds at least ``2d`` symbols and its last ``d`` symbols equal the ``d``
  symbols before them. The first depth found wins. The last ``d`` symbols then
  become one block token with one repeat, and the compressor enters block mode
  with depth ``d``. When no depth is found, ``s`` is a literal.
- Block mode. Each new symbol is compared with the symbol ``d`` places before
  it in the transaction. An equal symbol is held as a partial symbol. When
  ``d`` partial symbols are held, they are absorbed and the repeat count goes
  up by one. At 2,047 repeats, the largest count a block token holds, the
  block ends and the region restarts empty.
- A symbol that differs ends the block. The partial symbols are released as
  literals after the block token, and the differing symbol is a literal that
  starts the new region alone (the released partial symbols are not in it).
- A close, a cut or an abandon ends an open block in the same way, with the
  partial symbols released as literals.

Since 2d symbols must fit, the window is the last 16 symbols. A literal is
written as a state token, followed by a run token when its length is above
one. Tokens are in symbol order: the block token follows the literals of the
first occurrence and comes before the partial symbols released after it.

.. list-table::
   :header-rows: 1

   * - Symbols (length 1 unless given)
     - Tokens
   * - A B C B C B C D
     - A B C (2,2) D
   * - A B A B A
     - A B (2,1) A
   * - A B A B A B A B
     - A B (2,3)
   * - X Y Z X Y Z X Y W X Y W X Y
     - X Y Z (3,1) X Y W X Y (3,1)
   * - A B repeated 2,052 times, then C
     - A B (2,2047) A B (2,3) C
   * - A of 16,385 samples
     - A, run 16383, A

The block token is written ``(depth, repeats)``. Bits 13:11 of a block token
hold the depth minus one.

Release and buffering
^^^^^^^^^^^^^^^^^^^^^

A symbol's tokens can be sent once they can no longer change. A literal is
released when ``M - 1`` later symbols of its region have arrived, when a block
is found (every literal before the repeated symbols), when a block ends (the
block token and the partial symbols) and at the close, cut or abandon. The
released tokens wait in a 32-entry queue and leave one per cycle.

A symbol adds at most as many tokens as it has samples, and at most two. At
most 15 tokens are unreleased at any time (a block token and seven partial
symbols of two tokens). The queue sends a token in every cycle in which it
holds a released one, so once it has run empty it can fall behind by no more
than the unreleased tokens plus the two of the symbol then in progress. It
therefore never holds more than 17 entries at one sample per cycle, and the
last token of a transaction leaves at most 16 cycles after its close record.
The worst case is a depth-8 block with seven partial symbols of two samples
each and a two-sample symbol that differs at the close. Tokens of a transaction may also leave before its
close record, and the tokens of the next transaction always come after all
tokens of the previous one. The unit testbench checks both bounds on every
transaction (``make test``).

Token count and cut
^^^^^^^^^^^^^^^^^^^

The token count after a symbol is the number of tokens the transaction would
hold if it closed right after that symbol, by the rules above. A block that is
found or completes a repeat lowers the count, so only a literal can raise it.

When a symbol would raise the count above 256, the transaction is cut before
that symbol. The stored transaction is every symbol before it, with its token
count and signature, as if it had closed there. The runaway flag is set, and
``TXN_RUNAWAY`` counts it. The cut sample is the sample at which the offending
symbol ended, and the close record follows at stage 8 after it. A symbol is
never split, so a cut at 255 tokens before a two-token literal stores 255
tokens. A cut while a block is open stores the block token and the partial
symbols as literals. The closing sample's own symbol can also cause a cut.
The offending symbol and every later sample up to the next idle sample are
skipped. The runaway transaction is not closed again at that idle sample, and
it is never abandoned.

Signature
^^^^^^^^^

The signature is a hash of the stored symbols, so equal tokens always give an
equal signature. With ``n`` = SigBits (44):

- The symbol word is ``x = (length - 1) * 2048 + ID``, 25 bits.
- ``K(i) = splitmix64(0x4000 + i)`` for ``i`` = 0 to 25, with the finalizer
  of Hash.
- ``F(x)`` is ``K(25)`` XOR every ``K(i)`` for which bit ``i`` of ``x`` is
  set, cut to its low ``n`` bits.
- ``h`` is zero when the transaction opens, and each stored symbol sets
  ``h = (rotl_n(h, 5 mod n) + F(x)) mod 2^n``, where ``rotl_n`` rotates left
  within ``n`` bits.

The signature is ``h`` after the last stored symbol, with the bits above
``n`` zero.

Close records, tokens and abandon
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Event
     - Close record (stage 8)
     - Tokens
     - Counter
   * - close with symbols
     - tokens 1 to 256, runaway 0, signature
     - every token, first one marked
     - none
   * - cut
     - tokens 1 to 256, runaway 1, signature of the stored symbols
     - the stored tokens
     - ``TXN_RUNAWAY``
   * - close with no symbol
     - none
     - none
     - ``TXN_EMPTY``
   * - flush with a transaction open
     - none
     - the tokens of its symbols so far, then the abandon pulse
     - ``TXN_ABANDON``

The abandon pulse comes in token order, after the last token of the abandoned
transaction and in a cycle with no token. Its tokens are void. The run still
open at the flush is not a symbol. The next token marked first starts the
next transaction. ``idle_o`` is low while a transaction is open or any symbol,
close record or token is held, so the drain waits for the abandon pulse.
CLEAR empties the learned table and zeroes the three counters, which
saturate at 2^32-1.

Matcher
~~~~~~~

The matcher holds the token ring, the directory and the token pool. It places
every token in the ring as it arrives, decides on each close record in fixed
stages, and hands stores and compares to one engine that executes them in
decision order. We use the following notes for the RTL and for the reference
model.

Token ring
^^^^^^^^^^

- Every token takes the next value of a position counter that CLEAR zeroes.
  A transaction occupies as many positions as its token count, from the
  position of its first token. The tokens of an abandoned transaction keep
  their positions, so the next transaction starts after them.
- The ring holds 4,096 tokens in 512 words of eight. A position is needed
  from the decision of its transaction until the engine has finished the
  job, and the positions of a dropped transaction are never needed.
- A token is kept only when every position of its ring word that the token
  would overwrite is no longer needed. A token that is not kept before the
  decision of its transaction marks the transaction as lost.
- Tokens can trail their close record past the decision. A transaction that
  passes the ring check keeps every later token, because its job holds the
  oldest needed position at or before its first token. The engine still
  waits for those tokens, also when the tokens of an earlier dropped
  transaction are arriving in front of them.

Decision
^^^^^^^^

The close record is read at stage 8, the directory rows in the same cycle,
and the decision is made at stage 10. A lookup hits when a valid entry with
the same signature and runaway flag is in one of the four candidate sets, in
the stash or among the reservations. The checks are made in this order, and
the first that fails drops the transaction.

.. list-table::
   :header-rows: 1

   * - Check
     - Made for
     - Fails when
     - Counter
   * - job queue
     - every close
     - 16 jobs are waiting
     - ``DROP_JOBQ``
   * - ring
     - every close
     - the transaction is lost, or the end of its last ring word is more
       than 4,096 positions after the oldest needed position
     - ``DROP_RING``
   * - directory
     - a miss
     - the four candidate sets and the stash are full
     - ``DROP_DIR``
   * - pool
     - a miss
     - fewer free chunks than ``ceil(tokens / 4)``
     - ``DROP_POOL``

A hit that passes becomes a COMPARE job and a miss that passes becomes a
STORE job. A STORE takes its directory place by the Placement rules, its
chunks from the pool and its job slot at the decision. The ring and job-queue
checks depend on how far the engine has come, so the reference model takes
the reason of such a drop from the counters. A drop changes nothing but its
counter and ``IRQ_STATUS.txn_drop``, and its ring positions are released.

.. list-table::
   :header-rows: 1

   * - Stage
     - Event
   * - 8
     - close record, directory rows read
   * - 11
     - decision registered, ``TXN_USED`` and ``POOL_FREE`` updated
   * - 12
     - ``TXN_NEW`` and the drop counters updated
   * - 14
     - new-transaction source for a STORE, with its directory index and
       runaway flag

Close records must come at least two cycles apart, which every transaction
gives because it needs an active and an idle sample.

Reservations
^^^^^^^^^^^^

Every decision sees every earlier decision. A STORE enters a reservation at
its decision and leaves it two cycles after its directory row is written, once
no lookup that read the old row is still deciding. A lookup matches the
reservations as it matches the directory, and placement counts reserved ways
as full. Two closes of one new transaction a few cycles apart therefore give
one STORE and then COMPAREs, and two new transactions in one set take
different ways.

Engine
^^^^^^

The engine takes one job at a time from the 16-entry queue and walks it in
steps of four tokens, starting one step per cycle. A step waits until its
tokens have arrived. The job being walked has left the queue, so 16 more jobs
can wait behind it before the job-queue check drops a close.

- STORE copies the tokens into the chunks, then sets the count to 1. The
  entry reads as valid from then on.
- COMPARE reads the chunks of the hit entry and compares four tokens a step.
  A different length is a failed compare. When all tokens are equal the count
  goes up by one and ``TXN_KNOWN`` counts it.
- Count updates follow in job order. An update takes two cycles, or one for
  a stash entry or for the same entry as the update before.

A transaction of up to four tokens takes one step, so the engine keeps up with
the fastest close records (one every two cycles, two tokens each) and retires
one every 2.0 cycles. ``make test`` measures this in ``match_b2b_s1``.

The chunks of a transaction are consecutive, in the order they were taken from
the pool. Token ``i`` is token ``i mod 4`` of chunk ``head + i / 4``, unused
tokens of the last chunk are zero, every chunk links to the next one, and the
last chunk links to itself. Chunks are freed only by CLEAR.

Collisions and late stores
^^^^^^^^^^^^^^^^^^^^^^^^^^

A failed compare means that two contents share a signature. The engine then
looks the signature and runaway flag up again and compares with every entry
found, the failed one excepted, in order of bank and way and then stash slot.
The first equal entry gets the count as above.

When every compare fails, the engine inserts the transaction late, with the
directory and pool checks of the decision (a failure counts in ``DROP_DIR``
or ``DROP_POOL``, with no record). A late store copies the tokens, sets the
count to 1 and then passes a late record (``evt_o.late`` with the directory
index and runaway flag) to the event unit, and ``TXN_LATE`` counts it.

A late store takes its directory place and its pool chunks when the engine
reaches it, at the end of the failed search, and not at its close. A STORE
decided at a close before that point takes its place first, even when its
close came after the colliding one. This happens whenever a new signature
closes while the colliding COMPARE still waits in the job queue. The late
store is then placed by the Placement rules with the STORE's way already
taken, and its chunks follow those of the STORE.
Later closes of the late content compare after the late store and count on
it, so the count of every stored transaction is exact in either order.
``TXN_NEW`` counts only stores decided at close, while ``TXN_USED`` counts
both. Late records come in job order. The engine waits while the event
holding register is full, and jobs queue behind it.

The search takes several cycles per entry. Each close of a colliding content
that is not the entry compared first pays for the search again.

A count update that reaches 2^48-1 passes a record with ``evt_o.txn_sat``
and sets ``STATUS.txn_sat``. Later updates leave the count at 2^48-1 and pass
nothing.

Where matcher requests meet
^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two closes of one new transaction a few cycles apart
     - one STORE and one new-transaction source, the later close compares
       and the count is exact
   * - a compare against an entry whose store is still queued
     - the compare runs after the store, in job order
   * - a table read of an entry whose store is queued or running
     - the entry reads as not valid until its count is written
   * - a table read and a count update of one entry
     - the count before or after the update
   * - a close of a content whose late store is still queued
     - the compare runs after the late store and finds that entry
   * - a STORE decided while a colliding COMPARE of an earlier close is
       queued
     - the STORE takes its directory place and chunks first; the late store
       takes them when the engine reaches it

A directory or chunk read takes at most 8 cycles. Record lookups win the
directory rows, the engine's chunk writes win the pool, and the table read
then goes before pending row writes and the engine.

``idle_o`` of the matcher is low while a record is in the lookup stages, a
directory row write is pending, a job is queued or running, a count update or
a late or saturation record is waiting, or a ring word write is pending.

Sources, trigger and events
---------------------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Raised by
   * - 0
     - new state
     - a taken sample that inserted its vector
   * - 1
     - new transition
     - a change or run-start sample that inserted its key
   * - 2
     - forbidden
     - a change sample on a forbidden key, a run start on a forbidden self-loop
   * - 3
     - state saturation
     - the sample whose state count reaches 2^48-1
   * - 4
     - transition saturation
     - the sample whose transition count reaches 2^48-1
   * - 5
     - new transaction
     - the closing or cut sample of a transaction stored as new at close
   * - 6
     - late transaction
     - a store after a signature collision (never a trigger)
   * - 7
     - transaction saturation
     - a transaction count reaching 2^48-1 (never a trigger)

The active ``TRIG_ENABLE`` selects the sources 0 to 5 that trigger,
``EVT_ENABLE`` the sources that write event records, and ``IRQ_ENABLE`` the
interrupt bits. ``IRQ_STATUS`` bits 0 to 7 are set by every raised source,
whatever the other enables.

Trigger
~~~~~~~

A sample with a trigger-enabled source fires at the 16th rising edge after
its sampling edge. The trigger channel is free at that edge when ``trig_o``
and ``trig_ack_i`` were both low in the cycle before it. A fire on a free
channel sets ``trig_o`` at that edge, so ``trig_o`` is high from exactly 16
cycles after the sampling edge. A fire on a busy channel is merged: it is
counted once per sample in ``TRIG_MERGED`` and sets
``IRQ_STATUS.trig_merged``. ``trig_o`` stays high until an edge at which
``trig_ack_i`` is high, and falls at that edge. The channel is free again
once ``trig_ack_i`` has been seen low with ``trig_o`` low.

Event records
~~~~~~~~~~~~~

Every taken sample that raises at least one event-enabled source writes one
128-bit record into the 64-entry event FIFO, in sample order, at the same
edge that would raise ``trig_o`` (the 16th after its sampling edge). A record
that finds the FIFO full is dropped and counted in ``EVT_DROPS``. The trigger
does not depend on it.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 127:124
     - record type, 1 for an event
   * - 123:116
     - source bits (enabled sources only)
   * - 115:105
     - from ID: the previous sample's ID, or the sample's own ID when first
   * - 104:94
     - to ID: the sample's ID
   * - 93:82
     - directory index when the record carries source 5, 6 or 7, else zero
   * - 81
     - first sample after ARM
   * - 80
     - runaway flag when the record carries source 5, 6 or 7, else zero
   * - 79:64
     - zero
   * - 63:0
     - timestamp of the sample, or of the cycle the record was made for
       sources 6 and 7

A late or saturation record from the matcher is not tied to a sample. It
waits in a holding register for the first cycle in which no sample record is
due (a sample record dropped on a full FIFO still takes its cycle), and is
then written (or dropped if the FIFO is full). Its from and to
IDs are zero. While the holding register is full the matcher waits.

Records leave the FIFO either by EVT_POP over APB, while the trace writer is
disabled, or through the trace writer. An accepted EVT_POP frees its FIFO
entry at the edge that completes the CMD write, and ``EVT_STATUS.level``
counts it out from that edge. ``EVT_STATUS.valid`` is cleared at the same
edge. At the next edge the record reaches ``EVT_DATA0`` to ``EVT_DATA3`` and
sets ``EVT_STATUS.valid`` again, so the record is valid in the next APB
transfer, also one whose setup phase directly follows the write.

The entry freed by a pop can take a record only from the next edge on. A
record that arrives at the edge of the pop while the FIFO is full is
therefore dropped and counted in ``EVT_DROPS``, and the level after that edge
is 63.

An EVT_POP on an empty FIFO is refused, with the trace writer enabled or not.
It sets ``ERROR.pop_empty`` and clears ``EVT_STATUS.valid`` at the edge that
completes the write, so the next access reads valid 0. ``EVT_DATA0`` to
``EVT_DATA3`` keep the record popped before.

Table access
------------

One table request runs at a time, shown in ``TBL_STATUS.busy``. It ends
with ``TBL_STATUS.done`` and ``IRQ_STATUS.tbl_done``, also when it ends with
an error. ``done`` and ``error`` clear when the next request is accepted. No APB transfer waits
for a table. A read reads the table selected by ``TBL_CTRL.table`` at
``TBL_INDEX`` into ``TBL_DATA0`` to ``TBL_DATA7``. An index outside the
table sets ``TBL_STATUS.error`` with code 1 and reads nothing.

.. list-table::
   :header-rows: 1

   * - Table
     - Valid indexes
     - Data words
   * - 0 state
     - 0 to 1039, 2047
     - DATA0, DATA1 vector; DATA2, DATA3 count (DATA3 bits 15:0); DATA4 bit 0
       valid. Index 2047 reads the overflow count with valid set and vector
       zero
   * - 1 transition
     - 0 to 4127
     - DATA0 bits 10:0 from ID, 26:16 to ID; DATA1 bit 0 forbidden, bit 1
       required, bit 31 valid; DATA2, DATA3 count
   * - 2 directory
     - 0 to 2063
     - DATA0, DATA1 bits 11:0 signature; DATA2 bits 10:0 head chunk, 23:16
       length minus one, bit 30 runaway, bit 31 valid; DATA3, DATA4 count
   * - 3 chunk
     - 0 to 2047
     - DATA0, DATA1 tokens 0 to 3 (token 0 in DATA0 bits 15:0); DATA2 bits
       10:0 next chunk. Chunks from 2048 - ``POOL_FREE`` up are free and
       read undefined words

A read of an invalid state, transition or directory entry returns zero in
every data word. A read taken while ARMED is a snapshot that may be one
sample old. Read ports of their own serve reads and sweeps (a second copy of
the per-sample key and count memories, written together with the first), and
live counts are forwarded from the run registers, merge buffers and
write-back registers, so a read always completes within 8 cycles in any state
and traffic, and a read after DISARMED is exact.

Preload
~~~~~~~

PRELOAD looks up ``PRE_FROM`` and then ``PRE_TO`` (64-bit vectors as stored,
after lane select and mask) in the dictionary and inserts each that is
absent, without a source and with count zero. Both vectors are always tried,
so ``PRE_TO`` is inserted even when ``PRE_FROM`` fails. It then writes the transition
``{from ID, to ID}`` with ``PRE_FLAGS`` and ``PRE_COUNT``, inserting it when
absent and overwriting flags and count when present. Equal vectors preload a
self-loop. Preloaded entries are known, so their first sighting raises no
new-state or new-transition source.

If either vector cannot be inserted, ``TBL_STATUS.error`` is set with code 2
and the transition is not written; a vector inserted stays. If the
transition cannot be inserted, the error code is 3. A failed insert also sets
the table's full status bit as a sample would.

Trace writer
------------

The trace writer drains event records, and sweep records while a sweep runs,
to one of two destinations: a circular buffer in system memory, written over
AXI4, or the record stream. ``TRACE_CTRL.dest`` selects memory (0, the reset
value) or the stream (1).

The writer takes one record at a time. When an event record waits in the
event FIFO and the sweep has a record ready at the same take, the writer takes
the kind that it did not take last (the event record if it has taken none
since reset). Otherwise it takes the record that waits. This order is the
same for both destinations, and every record leaves in the order taken.

Destination
~~~~~~~~~~~

The destination is taken at the enable, that is at the edge that completes
an APB write which sets ``TRACE_CTRL.enable`` while it reads 0, from the
value of ``dest`` that the same write leaves. A write that changes ``dest``
at any other time is accepted and reads back, but the writer keeps the
destination it took until the next enable. After reset the destination is
memory.

Records taken before an enable finish at the destination they were taken
for. A stream enable therefore still lets the memory path write the records
it holds and complete the bursts in flight (a start-over pending from an
earlier memory enable included), and a memory enable still lets the stream
present the records it holds. Software that wants a clean switch disables the
writer and waits for ``TRACE_STATUS.idle`` before it enables the new
destination.

Memory
~~~~~~

The buffer has ``TRACE_SIZE`` bytes at ``TRACE_BASE``. The writer writes
128-bit beats in INCR bursts of 1 to 16 beats (size 4, ``awcache`` 0011,
``awprot`` 000, ``awlock`` 0, ``awqos`` 0, all strobes set) that never cross
a 4 KB boundary or the buffer end, with up to four bursts outstanding.
``TRACE_WRPTR`` and ``TRACE_RDPTR`` are byte offsets into the buffer. The
writer never writes the 16 bytes just before ``TRACE_RDPTR``, so the buffer
is full when the write pointer is 16 bytes behind the read pointer.

A record is stored little-endian: record bit 0 is bit 0 of the byte at the
lowest address. ``TRACE_WRPTR`` advances only across bursts whose responses,
and the responses of every earlier burst, came back OKAY. It crosses one
burst per edge in issue order, each at the edge after the later of two edges:
the edge that takes that burst's response and the edge at which it crossed
the burst issued before.

An error response (SLVERR or DECERR) sets ``TRACE_STATUS.error`` and
``IRQ_STATUS.trace_err`` and stops new bursts at the edge at which it is
taken (``m_axi_bvalid_i`` and ``m_axi_bready_o`` high). No burst is issued at
that edge or after it until writing resumes. A burst whose AW is presented in
the cycle that ends with that edge and is not accepted at it was issued
before the stop. It stays presented until it is accepted, and its data is
sent as for every other burst issued before the stop. So in the cycle after
an error response, ``m_axi_awvalid_o`` is high only for such a burst, never
for a new one.

Every outstanding burst issued after the failed one is treated as failed,
whatever its response, and the records of every failed burst are counted in
``TRACE_LOST``, which is final once every burst issued before the stop has
responded. The next write address rewinds to the start of the first failed
burst in issue order, which is the earliest burst with an error response or
any burst after it. Writing resumes there only when software has cleared the
error and every burst issued before the stop has finished its data and
returned its response, so no old burst can land on a slot written after the
restart.

Bursts use the IDs 0 to 3 in turn, so responses may return out of order.
A burst is issued once 8 records wait, or the oldest waiting record has
waited 8 cycles, or the burst reaches a 4 KB boundary, the buffer end or the
free space. A burst is decided in one cycle and its AW is presented from the
next. No burst is decided in the two cycles that follow the edge completing a
``TRACE_RDPTR`` write, because the free space is worked out a cycle ahead of
the decision, so ``m_axi_awvalid_o`` does not rise for a new burst in the
second or third cycle after that edge. An AW that rises in the first cycle
after it was decided from the old read pointer, which can only understate
the free space.

A memory enable starts a new buffer. ``TRACE_WRPTR`` reads zero from the
edge that completes the enable, and responses to bursts issued before that
edge never move it, so software sets ``TRACE_RDPTR`` to zero before it enables
the writer and then finds the new buffer empty. The start-over waits until
every burst in flight at the enable has responded, and no burst is issued
meanwhile. Then the next record goes to offset zero and a rewind still pending
from an error is dropped. While the start-over waits, ``TRACE_STATUS.full``
is that of the new buffer from offset zero and ``IRQ_STATUS.trace_wmark`` is
not set. The records of old bursts that respond OKAY stay in the old buffer,
and those of old bursts that fail are counted in ``TRACE_LOST``. Writing 1 to
``TRACE_CTRL.enable`` while the writer is enabled has no effect. The enable
clears neither ``TRACE_STATUS.error`` nor ``TRACE_LOST``, and while an error
is set no burst is issued, so writing after an enable waits for
TRACE_ERR_CLR. Clearing the enable stops taking records, and the records
already taken are still written, in bursts formed by the rules above.

TRACE_ERR_CLR takes effect one cycle after the edge that completes its APB
write. An error response taken at that edge wins, so the error stays set. A
response taken at the write edge or before it is cleared with the rest. A
clear while the writer is disabled ends the stop in the same way: records
already taken are written from the rewind point, and new records are taken
only once the writer is enabled again.

``IRQ_STATUS.trace_wmark`` is set when the unread bytes reach
``TRACE_WMARK`` while the writer is enabled for memory and no start-over
waits. It is set once per crossing: a clear while the unread bytes are still
at or above the mark leaves it clear until they have fallen below the mark and
reached it again, and a start-over with the unread bytes already at the mark
counts as a crossing.
A ``TRACE_WMARK`` of zero turns it off. ``TRACE_BASE`` and
``TRACE_SIZE`` (multiples of 16 bytes, size 256 bytes or more) can be
written only while the writer is disabled and idle.

Record stream
~~~~~~~~~~~~~

With the stream destination every record taken is presented on
``rec_data_o``, record bit ``i`` on ``rec_data_o[i]``, with ``rec_valid_o``
high. It leaves at a rising edge at which ``rec_ready_i`` is high too, which
we call a beat. The handshake is that of gz_lat's record stream:

- once ``rec_valid_o`` is high it stays high, with ``rec_data_o`` unchanged,
  until the beat;
- one record leaves per beat, in the order taken, and none is repeated or
  left out;
- ``rec_valid_o`` never waits for ``rec_ready_i``, and ``rec_ready_i`` may be
  high while ``rec_valid_o`` is low, which has no effect;
- while the block is in reset ``rec_valid_o`` is low.

The stream side holds at most three records, counting every record taken
for the stream that has not left, the one presented included. The writer
takes a record at an edge only if the stream side held fewer than three in
the cycle before that edge. A beat at that edge does not make room for it. A
record taken at an edge is presented at the earliest in the cycle after the
next edge. While records wait and ``rec_ready_i`` is high, the writer
takes a record at every edge, so the stream can carry a beat at every edge.

A stream that is held back only holds the records back. The event FIFO
fills, and a record that finds it full is dropped as in Event records, a
sweep waits with its next record, and the trigger never waits.

While the writer is enabled for the stream, no record enters the memory
path. Once the memory path has finished what it held at the enable, the AXI
ports stay idle and ``TRACE_WRPTR``, ``TRACE_RDPTR`` and ``TRACE_LOST`` keep
their values (``TRACE_RDPTR`` changes only by software writes).
``IRQ_STATUS.trace_wmark`` is not set and ``TRACE_STATUS.full`` reads 0. The
trace error and TRACE_ERR_CLR concern the memory path only and do not stop
the stream.

The writer takes records for either destination from the edge after the
enable, and takes none after the edge that completes a write clearing
``TRACE_CTRL.enable``. The records already taken for the stream still leave
on it, in order. A record presented and not taken stays presented, with the same data,
until its beat, whatever the enable and ``dest``, and the records behind it
follow. Event records left in the FIFO can then be read by EVT_POP.

Status
~~~~~~

``TRACE_STATUS.idle`` is set when no sweep runs, no burst is outstanding,
the writer holds no record for either destination (none presented on the
stream) and, while it is enabled, the event FIFO is empty.

Sweep
~~~~~

A sweep writes one record for every valid entry of the selected table, in
index order, then sets ``IRQ_STATUS.sweep_done``. The state sweep ends with
the overflow ID (index 2047). Each directory record is followed by one record
per chunk of its token chain, in chain order. The chunk table has no sweep of
its own, because a chunk record carries the index of its directory entry, so
``SWEEP_CTRL.table`` cannot be set to 3. The sweep reads through the
same read ports as TBL_READ, one entry at a time; a TBL_READ takes the next
free port turn, so it waits for at most one sweep read. A sweep records live
counts while ARMED and exact ones after DISARMED.

SWEEP_CANCEL ends a sweep in any of its steps and sets
``SWEEP_STATUS.cancelled``. A cancelled sweep also sets ``SWEEP_STATUS.done``
and ``IRQ_STATUS.sweep_done``. The cancel reaches the sweep at the edge after
the one that completes the CMD write, which we call C here. What it waits
for depends on the step the sweep is in at C:

- A record offered to the trace writer is the record in flight. It is
  written, and no record follows it. The sweep ends at the edge after the
  writer takes it, so it waits while the writer takes no record (held back
  or disabled).
- A table read of the sweep that has its port is completed, and its entry is
  not written. The sweep ends at the edge after the read completes, which is
  within 8 cycles as in Table access.
- Otherwise, including a sweep waiting for a port that a TBL_READ holds, the
  sweep ends by the edge after C and writes no further record.

``SWEEP_STATUS.busy`` reads 0 in every access phase after the edge at which
the sweep ends.

.. list-table::
   :header-rows: 1

   * - Record
     - Type
     - Fields
   * - state
     - 2
     - 123:113 index, 112:65 count, 64 zero, 63:0 vector
   * - transition
     - 3
     - 123:111 index, 110:100 from ID, 99:89 to ID, 88 forbidden,
       87 required, 86:48 zero, 47:0 count
   * - directory
     - 4
     - 123:112 index, 111:68 signature, 67:57 head chunk, 56:49 length
       minus one, 48 runaway, 47:0 count
   * - chunk
     - 5
     - 123:112 directory index, 111:101 chunk, 100:90 next chunk,
       89:64 zero, 63:0 tokens (token 0 in bits 15:0)

Register map
------------

All registers are 32 bits wide. A transfer to an address not listed, a write
to a read-only register, or a write of an illegal value completes with
``pslverr_o`` high and changes nothing. Writes honour ``pstrb_i``. ``CMD``
reads as zero. Bits not named in a field read as zero and ignore writes.
The read-only counter pairs (SAMPLES, UNARMED, TIMESTAMP, STATE_OVF and
TRANS_OVF) share one holding register: a read of a ``_LO`` word latches the
matching ``_HI`` word, and a read of any of their ``_HI`` words returns the
holding register, so a 64-bit or 48-bit counter is read LO first and then HI.
The holding register is zero after reset. Read-write pairs read their own
registers. A counter or status word returns its value in the cycle of the
access phase, except ``TRACE_STATUS.full``, which returns its value in the
cycle before the access phase. The APB completer has no wait states:
``pready_o`` is high whenever the block is out of reset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x475A4C41
     -
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x008
     - CMD
     - WO
     - 0
     - 0 ARM, 1 DISARM, 2 CLEAR, 3 PRELOAD, 4 TBL_READ, 5 EVT_POP,
       6 SWEEP_START, 7 SWEEP_CANCEL, 8 TRACE_ERR_CLR
   * - 0x00C
     - STATUS
     - RO
     - 0x80
     - 1:0 state, 2 dict_full, 3 trans_full, 4 dir_full, 5 tbl_busy,
       6 sweep_busy, 7 trace_idle, 8 trace_error, 9 txn_sat,
       22:16 event FIFO level
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - 0 to 7 sources, 8 dict_full, 9 trans_full, 10 dir_full, 11 cmd_err,
       12 tbl_done, 13 halted, 14 disarmed, 15 evt_drop, 16 trig_merged,
       17 txn_drop, 18 trace_err, 19 trace_wmark, 20 sweep_done
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - as IRQ_STATUS
   * - 0x018
     - ERROR
     - RW1C
     - 0
     - 0 cmd_refused, 1 pop_empty
   * - 0x020
     - LANE_SEL_LO
     - RW
     - 0x03020100
     - bits 8i+4:8i lane of vector byte i, i = 0 to 3
   * - 0x024
     - LANE_SEL_HI
     - RW
     - 0x07060504
     - vector bytes 4 to 7
   * - 0x028, 0x02C
     - VEC_MASK_LO, _HI
     - RW
     - all ones
     -
   * - 0x030, 0x034
     - IDLE_VALUE_LO, _HI
     - RW
     - 0
     -
   * - 0x038, 0x03C
     - IDLE_CARE_LO, _HI
     - RW
     - 0
     -
   * - 0x040
     - IDLE_CFG
     - RW
     - 0x00020010
     - 9:0 threshold C (2 to 1023), 16 user_idle_en, 17 learn_en
   * - 0x044
     - COMP_CFG
     - RW
     - 8
     - 3:0 max_depth (2 to 8)
   * - 0x048
     - TRIG_ENABLE
     - RW
     - 0x3F
     - sources 0 to 5
   * - 0x04C
     - EVT_ENABLE
     - RW
     - 0xFF
     - sources 0 to 7
   * - 0x060
     - TBL_CTRL
     - RW
     - 0
     - 1:0 table
   * - 0x064
     - TBL_INDEX
     - RW
     - 0
     - 12:0
   * - 0x068
     - TBL_STATUS
     - RO
     - 0
     - 0 busy, 1 done, 2 error, 5:4 error code
   * - 0x070 to 0x08C
     - TBL_DATA0 to 7
     - RO
     - 0
     - see Table access
   * - 0x090, 0x094
     - PRE_FROM_LO, _HI
     - RW
     - 0
     -
   * - 0x098, 0x09C
     - PRE_TO_LO, _HI
     - RW
     - 0
     -
   * - 0x0A0
     - PRE_FLAGS
     - RW
     - 0
     - 0 forbidden, 1 required
   * - 0x0A4, 0x0A8
     - PRE_COUNT_LO, _HI
     - RW
     - 0
     - HI bits 15:0
   * - 0x0B0 to 0x0BC
     - EVT_DATA0 to 3
     - RO
     - 0
     - popped record, bits 31:0 in EVT_DATA0
   * - 0x0C0
     - EVT_STATUS
     - RO
     - 0
     - 0 data valid, 14:8 FIFO level
   * - 0x100, 0x104
     - SAMPLES_LO, _HI
     - RO
     - 0
     - samples taken, counted one cycle after the sampling edge (UNARMED
       likewise)
   * - 0x108, 0x10C
     - UNARMED_LO, _HI
     - RO
     - 0
     - valid samples not taken
   * - 0x110, 0x114
     - TIMESTAMP_LO, _HI
     - RO
     - 0
     -
   * - 0x118
     - STATES_USED
     - RO
     - 0
     - valid dictionary entries, stash included
   * - 0x11C
     - TRANS_USED
     - RO
     - 0
     - valid transition entries, stash included
   * - 0x120, 0x124
     - STATE_OVF_LO, _HI
     - RO
     - 0
     - overflow ID count
   * - 0x128, 0x12C
     - TRANS_OVF_LO, _HI
     - RO
     - 0
     - transition-overflow counter
   * - 0x130
     - TRIG_MERGED
     - RO
     - 0
     - saturating
   * - 0x134
     - EVT_DROPS
     - RO
     - 0
     - saturating
   * - 0x140
     - TXN_USED
     - RO
     - 0
     - valid directory entries
   * - 0x144 to 0x168
     - TXN_NEW, TXN_KNOWN, TXN_EMPTY, TXN_ABANDON, TXN_RUNAWAY, DROP_JOBQ,
       DROP_RING, DROP_DIR, DROP_POOL, TXN_LATE
     - RO
     - 0
     - saturating 32-bit counters, one word each in this order
   * - 0x16C
     - POOL_FREE
     - RO
     - 2048
     - free pool chunks
   * - 0x180 to 0x19C
     - IDLE_ID0 to 7
     - RO
     - 0
     - 10:0 learned ID, 31 valid
   * - 0x1C0
     - TRACE_CTRL
     - RW
     - 0
     - 0 enable, 1 dest (0 memory, 1 stream), see Destination
   * - 0x1C4, 0x1C8
     - TRACE_BASE_LO, _HI
     - RW
     - 0
     - HI bits 15:0, bits 3:0 of LO read as zero and ignore writes
   * - 0x1CC
     - TRACE_SIZE
     - RW
     - 0x1000
     - bytes
   * - 0x1D0
     - TRACE_RDPTR
     - RW
     - 0
     - byte offset
   * - 0x1D4
     - TRACE_WRPTR
     - RO
     - 0
     - byte offset
   * - 0x1D8
     - TRACE_WMARK
     - RW
     - 0x800
     - bytes
   * - 0x1DC
     - TRACE_LOST
     - RO
     - 0
     - records lost to errors
   * - 0x1E0
     - TRACE_STATUS
     - RO
     - 1
     - 0 idle, 1 error, 3:2 last error response, 4 full
   * - 0x1E4
     - SWEEP_CTRL
     - RW
     - 0
     - 1:0 table (0 state, 1 transition, 2 directory with its chunks). The
       value 3 is illegal.
   * - 0x1E8
     - SWEEP_STATUS
     - RO
     - 0
     - 0 busy, 1 done, 2 cancelled

Interrupt
---------

``irq_o`` is high in every cycle in which some bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. A status bit is set by its event at the
edge given below and cleared by writing one to it. A bit set at an edge
reads as set in every access phase after that edge until it is cleared, and
``irq_o`` is high from that edge when the bit is enabled. An event that sets
a bit at the edge that completes a write clearing it wins, so the bit stays
set.

In the table, S is the sampling edge of the sample that raises the event,
and for a transaction that of its closing or cut sample. A counter named in
the table is taken to step even when it is saturated.

.. list-table::
   :header-rows: 1

   * - Bits
     - Set at
   * - 0 to 5, sources
     - S + 17, the edge after the one at which the sample fires or would
       fire ``trig_o``
   * - 6 and 7, sources
     - one edge after the event unit takes the record from the matcher. The
       take ends the cycle whose timestamp the record carries (or would
       carry, when ``EVT_ENABLE`` leaves the record out)
   * - 8, dict_full
     - S + 5 for the first sample whose vector cannot be inserted, one edge
       after ``STATUS.dict_full`` is set
   * - 9, trans_full
     - S + 10 for the first change or run-start sample whose key cannot be
       inserted, one edge after ``STATUS.trans_full`` is set
   * - 10, dir_full
     - the edge at which ``DROP_DIR`` counts the first directory failure, one
       edge after ``STATUS.dir_full`` is set (S + 12 for a failure at a
       close)
   * - 11, cmd_err
     - the edge that completes the refused ``CMD`` write
   * - 12, tbl_done
     - the edge at which ``TBL_STATUS.done`` is set
   * - 13, halted, and 14, disarmed
     - the edge at which ``STATUS.state`` leaves DRAINING
   * - 15, evt_drop
     - one edge after ``EVT_DROPS`` counts a record that found the event FIFO
       full (S + 17 for a sample record)
   * - 16, trig_merged
     - S + 17, one edge after ``TRIG_MERGED`` counts the merged fire
   * - 17, txn_drop
     - the edge at which the drop counter of its reason counts the drop
       (S + 12 for a drop at a close)
   * - 18, trace_err
     - the edge at which an error response is taken while
       ``TRACE_STATUS.error`` is clear
   * - 19, trace_wmark
     - the edge that ends the first cycle in which the unread bytes are at
       or above the mark by the rules of Memory, so one edge after the edge
       that moves ``TRACE_WRPTR``, or completes the ``TRACE_RDPTR`` or
       ``TRACE_WMARK`` write, that brings them there
   * - 20, sweep_done
     - the edge at which ``SWEEP_STATUS.done`` is set and
       ``SWEEP_STATUS.busy`` clears

A PRELOAD sets dict_full and trans_full as a sample would, with S the first
edge after the edge that completes its ``CMD`` write for ``PRE_FROM`` and the
second for ``PRE_TO`` and the transition. An error response taken at the edge
at which TRACE_ERR_CLR takes effect leaves ``TRACE_STATUS.error`` set, as in
Memory, and does not set trace_err.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - the same new vector or key on consecutive samples
     - inserted once, by the first sample; the later samples see it as known
   * - a table read and a sample update of the same entry
     - the read returns the value before or after that sample; after
       DISARMED it is exact
   * - preload and sample lookup
     - cannot meet: preload runs only while not ARMED
   * - an APB write of IRQ_STATUS or ERROR and a hardware set of the same bit
     - the set wins
   * - CLEAR and a transaction store
     - cannot meet: DRAINING ends only when the matcher is empty
   * - a sample record and a late matcher record in one cycle
     - the sample record is written first
   * - two trigger sources on one sample
     - one trigger, one record with both source bits
   * - ``halt_i`` and DISARM at one edge
     - the DISARM is taken; the drain ends in DISARMED
   * - an APB write to a shadow register while ARMED
     - accepted; it takes effect at the next ARM
   * - an error response and a burst ready to issue at one edge
     - the burst is not issued; its records wait for the end of the stop
   * - a write of ``TRACE_CTRL.dest`` while the writer is enabled
     - accepted and read back; the destination changes at the next enable
   * - clearing ``TRACE_CTRL.enable`` with a record presented on the stream
     - the record stays presented with the same data until its beat
