Guzheng-LAT interface specification
===================================

Guzheng-LAT watches the handshakes of one coherent fabric port: one request
channel and two response channels, every cycle. It tracks every outstanding
transaction ID in a table of ``Slots`` entries, measures the latency from a
request to its final response, keeps per-class statistics and latency
histograms, flags ID faults (responses nobody asked for, IDs reused while
outstanding, error responses), finds transactions that never complete, and
raises ``trig_o`` exactly 8 cycles after any handshake that raises an enabled
source. Timestamped records leave through an event FIFO, either on the record
stream or over APB. This note is what the ports and registers show, written
to verify from.

The block is passive. Every port signal of the fabric is an input, nothing
the block does can stall the fabric, and it takes one request and two
responses in every cycle, indefinitely.

All ports are synchronous to ``clk_i``. There is one clock and one reset.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``IdW``
     - 1 to 12
     - 12
     - transaction ID width
   * - ``AddrW``
     - 1 to 64
     - 52
     - request address width
   * - ``Slots``
     - 64 to 1024, a power of two
     - 256
     - outstanding transactions tracked at once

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
     - clock of the watched port, 320 MHz target
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released through a two-flop synchronizer
   * - ``req_valid_i``, ``req_ready_i``
     - in
     - 1
     - request handshake
   * - ``req_id_i``
     - in
     - ``IdW``
     - request transaction ID
   * - ``req_opcode_i``
     - in
     - 7
     - request opcode, mapped to a class
   * - ``req_addr_i``
     - in
     - ``AddrW``
     - request address, kept for slot reads
   * - ``rsp0_valid_i``, ``rsp0_ready_i``
     - in
     - 1
     - response channel 0 handshake
   * - ``rsp0_id_i``
     - in
     - ``IdW``
     - response transaction ID
   * - ``rsp0_kind_i``
     - in
     - 2
     - 0 PROGRESS, 1 DONE, 2 ERROR, 3 RETRY
   * - ``rsp1_*``
     - in
     -
     - response channel 1, as channel 0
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
   * - ``rec_valid_o``, ``rec_ready_i``
     - out, in
     - 1
     - record stream handshake
   * - ``rec_data_o``
     - out
     - 128
     - one event record a beat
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

Handshakes and time
-------------------

A request is taken at a rising edge of ``clk_i`` at which ``req_valid_i``
and ``req_ready_i`` are both high, and likewise a response on each response
channel. We call that edge the handshake edge. A response kind is PROGRESS
(not the last response of its transaction), DONE (final, good), ERROR (final,
error status) or RETRY (final, request refused). DONE, ERROR and RETRY are
the final kinds.

The timestamp is a free-running 64-bit counter that is zero in the first
cycle after the end of reset and increments on every edge. A handshake's
timestamp is the counter value in the cycle that ends with its handshake
edge. ``TIMESTAMP_LO`` and ``_HI`` read the counter.

A handshake is armed when the run state held before its edge is ARMED. Only
armed handshakes update statistics, raise sources, write records and fire
the trigger. The table follows every handshake from the first edge after the
end of reset, armed or not.

Outstanding table
-----------------

The table holds up to ``Slots`` transactions, one per slot, numbered from 0.
A slot holds the ID, the class, the start time (the low 32 bits of the
request's timestamp), the opcode and the address of one transaction, and two
marks: reported (a timeout was decided) and old (its age passed 2^31). Next
to the table, the untracked set holds one bit per ID for requests that found
the table full.

The handshakes of one edge take effect in a fixed order: ``rsp0``, then
``rsp1``, then the request. Each one sees the table as the ones before it
left it.

Requests
~~~~~~~~

The request's class is ``CLASS_MAP`` entry ``req_opcode_i`` of the active
configuration held after its handshake edge. Then:

#. If the ID has a valid slot, the request is a duplicate. It takes the slot
   over: the slot gets the new class, start time, opcode and address, both
   marks are cleared, the old transaction counts as abandoned in its own
   class, and the duplicate source is raised.
#. Otherwise, if the ID is in the untracked set, the request is a duplicate
   too. The old transaction counts as abandoned in the block total only,
   because its class is unknown, its bit is cleared, the duplicate source is
   raised, and the request goes on as in the next step.
#. The request takes the lowest free slot. A slot retired by ``rsp0`` or
   ``rsp1`` at the same edge is free for it. Both marks are cleared.
#. If no slot is free, the request is untracked: its ID bit is set in the
   untracked set, it counts in ``UNTRACKED``, and the full source is raised.

A request that takes a slot, by allocation or takeover, counts in the
``REQUESTS`` of its class.

Responses
~~~~~~~~~

#. If the ID has a valid slot, a PROGRESS response does nothing. A final
   response retires the slot. DONE and ERROR complete the transaction with a
   latency and count in its class. ERROR also counts in ``ERRORS`` and raises
   the error source. RETRY counts in ``RETRIES`` and gives no latency.
#. Otherwise, if the ID is in the untracked set, a PROGRESS response does
   nothing, and a final response clears the bit and counts in ``UNMATCHED``.
#. Otherwise, in the settle window after reset the response counts in
   ``STALE``. After the window it counts in ``ORPHANS`` and raises the orphan
   source. The kind does not matter in either case.

The settle counter is zero in the first cycle after the end of reset,
increments on every edge, and stops at 65,535. A response is in the settle
window when the counter in the cycle that ends with its handshake edge is
below ``SETTLE``. The window covers transactions that were issued before the
reset ended and complete after it. ``STATUS.settling`` shows it.

Latency
~~~~~~~

The latency of a DONE or ERROR completion is the response's timestamp minus
the start time, modulo 2^32, so it is at least 1. For a slot marked old it is
2^32-1. The scanner marks every valid slot old at its first compare with an
age of 2^31 or more, so a latency below 2^31 is exact, and one of
2^31 + ``Slots`` + 8 or more reads as 2^32-1.

Outstanding counts
~~~~~~~~~~~~~~~~~~

``OUTSTANDING`` of a class counts its valid slots, and the total counts all
valid slots. The counts are table state, not statistics. They follow every
allocation, takeover and retirement in every run state, CLEAR never changes
them, and they change at the 3rd edge after the handshake edge. A takeover
moves one transaction from the old class to the new one. The untracked set is
not counted.

Age scanner and timeouts
------------------------

The scanner compares one slot per cycle, visiting slots 0 to ``Slots`` - 1
in turn, from the end of reset and in every run state. The age of a slot at a
compare is the timestamp of the compare's cycle minus the start time, modulo
2^32, or 2^32-1 for an old slot.

A compare finds a timeout when the slot is valid, not reported, the active
``TIMEOUT`` of its class is not zero, and the age is above it. The slot is
marked reported, so a transaction times out at most once. The timeout raises
the timeout source only if the run state before the edge that ends the
compare's cycle is ARMED, and then counts in ``TIMEOUTS``. A timeout is
reported (record, trigger and interrupt at the 8th edge after the compare's
cycle) at most ``Slots`` + 8 cycles after the first cycle in which its age
is above ``TIMEOUT``, for a ``TIMEOUT`` of 16 or more. For a smaller value it
can take one more pass of ``Slots`` cycles.

An allocation, takeover or retirement of a slot cancels every compare of
that slot in flight, up to the edge that sets its marks, and also the compare
of that slot that starts at the next edge, whose payload read may still see
the old owner. So no timeout or old
mark is ever given to a new owner on behalf of an old one, and no timeout is
decided for a transaction after the edge that retired it. A timeout decided
before the retirement is still reported at its 8th edge, and its record
carries the retired transaction's ID, slot and age.

Slot reads
~~~~~~~~~~

The SLOT_READ command reads slot ``SLOT_INDEX`` without taking the
scanner's place: the scanner captures the slot at its next compare of it.
``SLOT_STATUS.busy`` is set at the command edge. At most ``Slots`` + 8 cycles
later ``SLOT_STATUS.done`` and ``IRQ_STATUS.slot_done`` are set, busy is
cleared, and the result stands in ``SLOT_INFO``, ``SLOT_START``,
``SLOT_AGE`` and ``SLOT_ADDR``. ``SLOT_INFO.changed`` is set when an
allocation, takeover or retirement of the slot was decided while the read
was in flight, from the command edge on. A handshake takes effect in the
table at the 2nd edge after its handshake edge, so changed covers the
handshakes from two edges before the command edge until done. A cancel of
the compare that carries the read drops only its timeout decision, so the
read still completes. Without it, the result is the slot's state at one point
between the command and done. When ``SLOT_INFO.valid`` is clear, every other
field except changed reads zero. ``SLOT_STATUS.done`` stays set until the next
SLOT_READ.

Statistics
----------

Each class and the block as a whole keep:

.. list-table::
   :header-rows: 1

   * - Statistic
     - Width
     - Counts
   * - ``COMPL``
     - 48
     - DONE and ERROR completions
   * - ``LAT_SUM``
     - 64
     - sum of their latencies
   * - ``LAT_MIN``, ``LAT_MAX``
     - 32
     - smallest and largest latency, all ones and zero when there is none
   * - ``ERRORS``
     - 32
     - ERROR completions
   * - ``RETRIES``
     - 32
     - RETRY retirements
   * - ``ABANDONED``
     - 32
     - transactions dropped by a duplicate request
   * - ``REQUESTS``
     - 48
     - requests that took a slot
   * - ``OUT_HWM``
     - 11
     - high-water mark of ``OUTSTANDING``

The block counters are ``UNTRACKED``, ``DUPLICATES``, ``ORPHANS``, ``STALE``,
``UNMATCHED`` and ``TIMEOUTS`` (32 bits each), with ``EVT_DROPS`` and
``TRIG_MERGED`` of the event unit. Every counter saturates at its all-ones
value. A block total is the sum over the classes (the minimum and maximum
over them), except that the total ``ABANDONED`` also counts the untracked
duplicates.

Every statistic and block counter counts only armed handshakes and armed
timeouts, and is updated at the 8th edge after the handshake edge. The two
completions of one edge can fall in one class, and both count. When the run
state before an edge is ARMED, each ``OUT_HWM`` at that edge takes the larger
of itself and its count as loaded at that edge.

CLEAR zeroes every statistic, block counter and histogram bin at the edge
that completes its write, sets ``LAT_MIN`` to all ones and loads each
``OUT_HWM`` with its count as loaded at that edge. A handshake at that edge
or before it never reaches the statistics, even if its update was still in
flight. CLEAR never touches the table, the untracked set, the outstanding
counts, the event FIFO, the trigger or ``IRQ_STATUS``.

Slow and limit
~~~~~~~~~~~~~~

A DONE or ERROR completion raises the slow source when its latency is above
the active ``SLOW`` of its class. A request raises the limit source when it
takes a slot of class ``c`` and the count of ``c`` after the edge's updates
is above the active ``LIMIT`` of ``c`` while the count before them was not, so
the source fires once per crossing.

Histograms
----------

Each class has 32 latency bins, and each response channel keeps its own
32-bit saturating count per bin. A DONE or ERROR completion counts in the bin
of its class on the channel that carried it. The bin ``b`` of latency ``L``
with the active ``BIN_CFG`` and ``BIN_BASE`` of the class is:

- log mode (``BIN_CFG.linear`` clear): with ``v = L >> shift``, ``b = 0`` for
  ``v = 0``, else ``b = min(31, floor(log2(v)) + 1)``;
- linear mode: ``b = 0`` for ``L < BIN_BASE``, else
  ``b = min(31, (L - BIN_BASE) >> shift)``.

A read of ``HIST`` word ``32c + b`` returns the sum of both channels' bins,
saturated to 2^32-1. It includes every completion whose handshake edge is at
least 16 cycles before the read's setup phase, and may include later ones.
A bin read has one wait state, or two after the end of reset when its setup
phase falls in reset.

Sources and trigger
-------------------

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
     - Raised by
   * - 0
     - orphan
     - a response with no slot and no untracked bit, after the settle window
   * - 1
     - duplicate
     - a request whose ID has a valid slot or is in the untracked set
   * - 2
     - error
     - an ERROR response that retires a slot
   * - 3
     - slow
     - a completion slower than its class's ``SLOW``
   * - 4
     - limit
     - a request that lifts its class's count above ``LIMIT``
   * - 5
     - full
     - a request that finds no free slot
   * - 6
     - timeout
     - a scanner compare that finds a timeout

Every source is raised by an armed handshake, or by a timeout whose compare
ends in ARMED. The active ``TRIG_ENABLE`` selects the sources that fire the
trigger, ``EVT_ENABLE`` those that write a record and ``IRQ_ENABLE`` those
that drive ``irq_o``. ``IRQ_STATUS`` bits 0 to 6 are set by every raised
source at its 8th edge, whatever the enables.

Trigger
~~~~~~~

A handshake with a trigger-enabled source fires at the 8th rising edge after
its handshake edge, and a timeout at the 8th edge after the edge that ends
its compare's cycle. The trigger channel is free at that edge when ``trig_o``
and ``trig_ack_i`` were both low in the cycle before it. A fire on a free
channel sets ``trig_o`` at that edge, so ``trig_o`` is high from exactly 8
cycles after the handshake edge. All fires at one edge are one fire. A fire
on a busy channel is merged: ``TRIG_MERGED`` counts one per edge and
``IRQ_STATUS.trig_merged`` is set. ``trig_o`` stays high until an edge at
which ``trig_ack_i`` is high and falls at that edge. The channel is free
again once ``trig_ack_i`` has been seen low with ``trig_o`` low.

Event records
-------------

Each armed handshake that raises at least one event-enabled source writes
one record, carrying every source it raised, and so does each armed timeout
with the timeout source event-enabled. Up to four records are written at one
edge, the 8th after their handshake edge, in the order ``rsp0``, ``rsp1``,
request, scanner.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 127:126
     - channel: 0 ``rsp0``, 1 ``rsp1``, 2 request, 3 scanner (a timeout)
   * - 125:120
     - source bits 5 to 0 raised by the handshake, zero for a timeout
   * - 119:113
     - opcode, zero for a response with no slot
   * - 112:110
     - class, zero for a response with no slot
   * - 109:100
     - slot, zero for a response with no slot and for a full request
   * - 99:88
     - ID, zero-extended
   * - 87:32
     - low 56 bits of the handshake's timestamp, or of the compare's cycle
   * - 31:0
     - latency of a DONE or ERROR completion, age of a timeout, else zero

The event FIFO holds 256 records. A record that finds it full is dropped,
counted in ``EVT_DROPS`` and sets ``IRQ_STATUS.evt_drop``. With a level of
``L`` before an edge, the first 256 - ``L`` records of the edge are written
and the rest are dropped. A pop or a stream beat at that edge does not make
room for them. The trigger never depends on the FIFO. ``STATUS.evt_level``
counts the records held, including one presented on the record stream.

Records leave the FIFO in order, one of two ways:

- With ``REC_CTRL.stream_en`` set, the oldest record is presented on
  ``rec_data_o`` with ``rec_valid_o`` high and leaves at an edge at which
  ``rec_ready_i`` is high too. Once ``rec_valid_o`` is high it stays high with
  the same data until that edge, even if ``stream_en`` is cleared.
- With ``stream_en`` clear and no record presented, EVT_POP moves the oldest
  record to ``EVT_DATA0`` (bits 31:0) to ``EVT_DATA3``. An accepted EVT_POP
  clears ``EVT_STATUS.valid``, and the record reaches ``EVT_DATA`` one cycle
  later and sets it again, so it is valid at the next APB access.

Run control
-----------

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - DISARMED
     - 0
     - handshakes are tracked but not counted
   * - ARMED
     - 1
     - handshakes are tracked, counted and raise sources
   * - HALTED
     - 3
     - as DISARMED, entered by ``halt_i``

Commands are written to ``CMD``, one bit per write. A write of zero does
nothing. A write with more than one bit set, with a bit above 4, or a command
that its state does not allow, is refused: nothing happens, and
``ERROR.cmd_refused`` and ``IRQ_STATUS.cmd_err`` are set. The APB transfer
completes without ``pslverr_o``. Every command takes effect at the edge that
completes its write.

.. list-table::
   :header-rows: 1

   * - Command
     - Allowed in
     - Effect
   * - ARM
     - DISARMED, HALTED
     - copies the shadow registers to the active configuration; the state
       becomes ARMED, so the first armed handshake is at the next edge
   * - DISARM
     - ARMED, HALTED
     - the state becomes DISARMED
   * - CLEAR
     - any state
     - zeroes the statistics, see Statistics
   * - EVT_POP
     - ``REC_CTRL.stream_en`` clear, no record presented, FIFO not empty
     - see Event records; on an empty FIFO it is refused and also sets
       ``ERROR.pop_empty``
   * - SLOT_READ
     - no slot read busy
     - see Slot reads

The shadow registers are ``TRIG_ENABLE``, ``EVT_ENABLE``, ``CLASS_MAP0`` to
15 and the class configuration blocks. Every other register takes effect at
once. An APB write to a shadow register is accepted in any state and takes
effect at the next ARM. The active configuration holds the reset values
until the first ARM. A handshake less than 8 cycles before an ARM may be
judged slow, binned and compared with its limit, and its sources enabled
for the trigger and for records, under either configuration.

``halt_i`` is sampled on every edge. When it is high at an edge while the
state is ARMED, the state becomes HALTED at that edge and
``IRQ_STATUS.halted`` is set. The handshakes at that edge are still armed.
Only ARM or DISARM leave HALTED. ``halt_i`` in other states is ignored.

Reset
-----

``rst_ni`` resets the whole block, which is one clock domain. The block stays
in reset until the second rising edge of ``clk_i`` at which ``rst_ni`` is
sampled high. We call that edge the end of reset.

While in reset ``pready_o``, ``pslverr_o``, ``irq_o``, ``trig_o`` and
``rec_valid_o`` are low, so no APB transfer or stream beat completes, and
handshakes are ignored. After reset the block is DISARMED, the table and the
untracked set are empty, every statistic, count and status bit is zero
(``LAT_MIN`` all ones), the registers hold their reset values, the active
configuration equals the reset values, and the timestamp and settle counter
are zero in the first cycle after the end of reset.

In the first cycle after the end of reset an APB transfer completes normally
and a handshake at the edge that ends that cycle is tracked.

Transactions issued before a reset of the block alone are unknown to it.
Each of their responses, PROGRESS included, counts as stale inside the
settle window and as an orphan after it, so ``SETTLE`` should cover the
port's longest latency. A duplicate of such a transaction cannot be flagged,
because the block takes it as a new request.

Register map
------------

All registers are 32 bits wide. A transfer to an address not listed, or a
write to a read-only register, completes with ``pslverr_o`` high and changes
nothing. Writes honour ``pstrb_i``. ``CMD`` reads as zero. Bits not named in a
field read as zero and ignore writes. The read-only pairs ``COMPL``,
``LAT_SUM`` and ``REQUESTS`` of every statistics block and ``TIMESTAMP``
share one holding register: a read of a ``_LO`` word latches the matching
``_HI`` word, and a read of any ``_HI`` word returns the holding register.
The holding register is zero after reset. The APB completer has no wait
states except on ``HIST`` reads, which have one. A read returns the value in
the cycle of the access phase.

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
     - 0x475A4C54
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
     - 0 ARM, 1 DISARM, 2 CLEAR, 3 EVT_POP, 4 SLOT_READ
   * - 0x00C
     - STATUS
     - RO
     - 0x4
     - 1:0 state, 2 settling, 3 slot_busy, 4 rec_presented,
       24:16 evt_level
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - 6:0 sources, 8 cmd_err, 9 halted, 10 evt_drop, 11 trig_merged,
       12 slot_done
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
   * - 0x01C
     - SETTLE
     - RW
     - 0xFFFF
     - 15:0 settle window in cycles
   * - 0x020
     - TRIG_ENABLE
     - RW, shadow
     - 0x7F
     - sources 0 to 6
   * - 0x024
     - EVT_ENABLE
     - RW, shadow
     - 0x7F
     - sources 0 to 6
   * - 0x028
     - REC_CTRL
     - RW
     - 0
     - 0 stream_en
   * - 0x02C
     - CAPS
     - RO
     -
     - 3:0 ``IdW``, 11:8 log2(``Slots``), 22:16 ``AddrW``
   * - 0x030
     - EVT_STATUS
     - RO
     - 0
     - 0 valid
   * - 0x040 to 0x04C
     - EVT_DATA0 to 3
     - RO
     - 0
     - popped record, bits 32i+31:32i in word i
   * - 0x050
     - SLOT_INDEX
     - RW
     - 0
     - log2(``Slots``)-1:0
   * - 0x054
     - SLOT_STATUS
     - RO
     - 0
     - 0 busy, 1 done
   * - 0x058
     - SLOT_INFO
     - RO
     - 0
     - 0 valid, 1 reported, 2 old, 3 changed, 6:4 class, 14:8 opcode,
       27:16 ID
   * - 0x05C
     - SLOT_START
     - RO
     - 0
     - start time
   * - 0x060
     - SLOT_AGE
     - RO
     - 0
     - age at the compare
   * - 0x064, 0x068
     - SLOT_ADDR_LO, _HI
     - RO
     - 0
     - request address
   * - 0x080 to 0x0BC
     - CLASS_MAP0 to 15
     - RW, shadow
     - 0
     - bits 4j+2:4j of word k: class of opcode 8k+j
   * - 0x100 + 0x20c
     - TIMEOUT of class c
     - RW, shadow
     - 0
     - timeout in cycles, 0 disables
   * - 0x104 + 0x20c
     - SLOW of class c
     - RW, shadow
     - 0xFFFFFFFF
     - slow threshold in cycles
   * - 0x108 + 0x20c
     - LIMIT of class c
     - RW, shadow
     - 0x7FF
     - 10:0 outstanding limit
   * - 0x10C + 0x20c
     - BIN_CFG of class c
     - RW, shadow
     - 0
     - 0 linear, 12:8 shift
   * - 0x110 + 0x20c
     - BIN_BASE of class c
     - RW, shadow
     - 0
     - first latency of linear bin 1 and up
   * - 0x200 + 0x40c
     - statistics of class c
     - RO
     -
     - see below
   * - 0x400
     - block totals
     - RO
     -
     - see below
   * - 0x440
     - UNTRACKED
     - RO
     - 0
     -
   * - 0x444
     - DUPLICATES
     - RO
     - 0
     -
   * - 0x448
     - ORPHANS
     - RO
     - 0
     -
   * - 0x44C
     - STALE
     - RO
     - 0
     -
   * - 0x450
     - UNMATCHED
     - RO
     - 0
     -
   * - 0x454
     - TIMEOUTS
     - RO
     - 0
     -
   * - 0x458
     - EVT_DROPS
     - RO
     - 0
     -
   * - 0x45C
     - TRIG_MERGED
     - RO
     - 0
     -
   * - 0x460, 0x464
     - TIMESTAMP_LO, _HI
     - RO
     - 0
     -
   * - 0x800 to 0xBFC
     - HIST
     - RO
     - 0
     - word 32c + b: bin b of class c, both channels

A statistics block, per class and for the block totals:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
   * - 0x00, 0x04
     - COMPL_LO, _HI (15:0)
   * - 0x08, 0x0C
     - LAT_SUM_LO, _HI
   * - 0x10
     - LAT_MIN
   * - 0x14
     - LAT_MAX
   * - 0x18
     - ERRORS
   * - 0x1C
     - RETRIES
   * - 0x20
     - ABANDONED
   * - 0x24, 0x28
     - REQUESTS_LO, _HI (15:0)
   * - 0x2C
     - OUTSTANDING (10:0)
   * - 0x30
     - OUT_HWM (10:0)

Interrupt
---------

``irq_o`` is high in every cycle in which some bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. A status bit is set by its event and
cleared by writing one to it. An event at the same edge as the clear wins.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - final responses to one ID on both channels at one edge
     - ``rsp0`` retires the slot; ``rsp1`` finds no slot and is stale or an
       orphan
   * - a final response on ``rsp0`` and a PROGRESS on ``rsp1`` to one ID at
       one edge
     - the PROGRESS finds no slot and is stale or an orphan, as for any
       response after the final one
   * - a final response and a request on one ID at one edge
     - the response retires the old transaction and the request opens a new
       one, which is not a duplicate; it may take the slot just freed
   * - a full table, a final response and a request for a new ID at one edge
     - the request takes the slot the response freed (the lowest, if two)
   * - a response one cycle after its request
     - it finds the slot
   * - a PROGRESS response and a request on one untracked ID at one edge
     - the response is silent; the request is a duplicate of the untracked
       one
   * - a final response and a request on one untracked ID at one edge
     - the response clears the bit and counts in ``UNMATCHED``; the request
       is a new one
   * - a request on an untracked ID while the table is full
     - duplicate and full: the bit stays set, one record with both sources
   * - a slot retired and reallocated while the scanner holds a compare of it
     - the compare is cancelled; neither owner times out from it
   * - a timeout compare and a retirement of the same slot at one edge
     - the retirement wins; no timeout
   * - CLEAR and completions in flight
     - handshakes at or before the CLEAR edge are not counted; later ones are
   * - an APB write of ``IRQ_STATUS`` or ``ERROR`` and a hardware set of the
       same bit
     - the set wins
   * - an APB write to a shadow register while ARMED
     - accepted; it takes effect at the next ARM
   * - an ARM and a handshake at one edge
     - the handshake is not armed; its class comes from the new map
   * - a slot read and an event on that slot
     - ``SLOT_INFO.changed`` is set, or the result is consistent as in Slot
       reads
   * - four records and a pop when the FIFO is full
     - the pop does not make room at that edge; all four are dropped
   * - several sources of one handshake
     - one record with every source bit, one fire
   * - fires of several handshakes at one edge
     - one fire; on a busy channel one merge
   * - ``halt_i`` and DISARM at one edge
     - DISARM is taken; no halted interrupt

Integration
-----------

A CHI requester maps TXREQ to the request channel and RXRSP and RXDAT to the
two response channels. The last beat of CompData and Comp are DONE (ERROR
when RespErr is set), RespSepData and DBIDResp are PROGRESS, and RetryAck is
RETRY. The opcode is the request opcode and the ID the TxnID.

An AXI or ACE port uses one instance for reads (AR on the request channel, R
with RLAST as DONE or ERROR and other beats as PROGRESS) and one for writes
(AW on the request channel, B as DONE or ERROR). The AXI ID is the ID, and
the opcode can carry the burst type or the ACE snoop type. A single instance
can watch both directions only where one request channel carries both, with
the ID formed as {direction, AXI ID} within ``IdW`` bits.

A CHI read with separate responses (RespSepData on RXRSP and DataSepResp on
RXDAT) has no fixed order between its response and its last data beat. The
block does not track such pairs, so the port's adapter must mark as DONE
whichever of the two comes last and the other as PROGRESS. Otherwise a
RespSepData after the last data beat is an orphan.

The ready signals are the fabric's own, so a handshake is counted exactly
when the fabric transfers it.

Protocol models
---------------

The rules of the outstanding table are model-checked in Murphi, in two models
at the smallest size at which requests collide: two IDs, two slots, and a
request and two responses at every edge. The rest of the port's IDs are one
source, OTHER, whose transactions fill slots, never share an ID with the two
modelled ones and never fault. The models are in ``dv/lat/murphi`` and
``make lat-model`` runs them with rumur, outside ``make ci``. A run fails on an
assertion, an invariant, a deadlock, or when it is not complete within five
minutes.

.. list-table::
   :header-rows: 1

   * - Run
     - Model
     - States
     - Time
   * - ``messages``
     - handshakes against the rules
     - 57,384
     - 0.9 s
   * - ``table_full``
     - table pipeline, OTHER on, scanner off
     - 215,601
     - 45.2 s
   * - ``table_scan``
     - table pipeline, OTHER off, scanner and slot reads on
     - 226,221
     - 8.7 s

The times were measured by ``make lat-model`` on a shared machine and vary
with its load. The table model runs twice because both parts together did not
finish within five minutes.

Messages model
~~~~~~~~~~~~~~

The fabric issues requests and PROGRESS, DONE, ERROR and RETRY responses on
both channels, legally per ID, and as faults it sends orphan responses and
duplicate requests. The monitor can be reset alone with transactions in
flight. The fabric goes on while the monitor is in reset, and the settle
window is a flag that is set at the end of reset and cleared once. The
monitor follows the rules of Outstanding table, with the handshakes of an edge
in the order ``rsp0``, ``rsp1``, request. Each response is classified by the
fabric when it is issued, against the transactions live at the start of the
cycle, and the monitor's outcome must agree:

- a tracked transaction's response hits its own slot, and its final response
  retires exactly that slot;
- an untracked transaction's PROGRESS is silent and its final response is
  unmatched;
- a response with no transaction, or of a transaction issued before the
  monitor's reset, is stale inside the window and an orphan after it;
- a duplicate request is flagged, by a takeover of the old slot or as an
  untracked duplicate, and a new request never is;
- a request is untracked only when the fabric's own transactions hold every
  slot after the responses of its edge.

Between edges every ID holds at most one slot or its untracked bit, and the
table agrees with the fabric's live transactions. From every state all
transactions can finish and the table can empty.

Left out: duplicates of a transaction issued before the monitor's reset,
because the monitor cannot see them (the request is taken as a new one), and
rewrites of ``SETTLE`` that open the window again.

Table model
~~~~~~~~~~~

The table model steps one clock edge at a time through the stages of the
plan. A transaction is a token that stands for its start time and class.

.. list-table::
   :header-rows: 1

   * - Edge
     - Table
     - Scanner, compare starting at edge a
   * - E0
     - handshake registers
     - a: payload copy read
   * - E1
     - hit vectors and untracked bits, from the flops
     - a+1: valid and reported marks read
   * - E2
     - decision: CAM, class flops, free vector, untracked set; slot events
     - a+2: decide
   * - E3
     - payload copies read by retiring responses, then written
     - a+3: reported mark committed, an event at that edge wins
   * -
     -
     - a+4: timeout confirmed

The decision forwards the slots and untracked bits written at the edge before
it into its hits, because the hits were taken a cycle before that edge. The
free vector includes the slots that the responses of the same edge retire.
Slot events decided at an edge cancel the scanner's compares of that slot at
the next edge. Slot reads are carried by the first compare of the slot that
starts after the command edge and completed at its decide stage.

Checks:

- ownership: an ID holds at most one valid slot or its untracked bit;
- classification: a response hits only its own transaction's slot or
  untracked bit, a response of a live transaction is never an orphan, and a
  duplicate is flagged exactly when the fabric issued one;
- data: a retiring response reads its own transaction's class from the flops
  and its own start from the payload copy, and a confirmed timeout belongs to
  the slot's current owner, at most once per transaction;
- slot reads: a read is picked up within one scanner pass, and when changed
  is clear its start belongs to the owner in its marks;
- no deadlock: the pipeline takes a new group of handshakes at every edge.

Left out, to keep each run within five minutes:

- PROGRESS responses, which take the path of a final response through the
  hits and change nothing;
- ``rsp0`` carries only final responses of live transactions, orphans arrive
  on ``rsp1`` and only in the run with OTHER, and at most one OTHER
  transaction is around;
- reset, the settle window and the armed state, which the messages model and
  the statistics cover;
- the old mark, which takes the reported mark's path, the age itself (the
  decide stage may find any valid unreported slot late), and the scanner's
  timeout path after the confirm stage;
- slot reads of slot 1, and the read's result fields other than valid, owner
  and start;
- the full table and the untracked set together with the scanner.

The scanner has four positions a pass, slots 0 and 1 and two others, the
shortest pass in which a slot never has two compares in flight. A free slot's
old payload is dropped once no retiring response will read it, and an
undefined start never matches a transaction.

Decisions and findings
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Test
   * - ``rsp0`` final and ``rsp1`` PROGRESS of one transaction at one edge
     - Found by the messages model. The order rule makes the PROGRESS stale
       or an orphan. Settled in Where requests meet: it stays so, as for any
       response after the final one. With the channel map of Integration a
       legal port never sends this pair; the model treats it as a fault.
     - ``top_model_progress_with_final``
   * - allocation or takeover, then the scanner reads the payload copy at the
       edge that writes the new owner's payload
     - Found by the table model: the compare took the old start with the new
       owner's marks and reported the new owner. Decided: the events of an
       edge also cancel the compare that starts at the next edge.
     - ``top_model_scan_write_edge``
   * - a slot event decided at the edge of the SLOT_READ command
     - Found by the table model: the read returned the old start with the new
       owner. Decided: an event at the command edge sets
       ``SLOT_INFO.changed``.
     - ``top_model_slot_read_command_edge``
   * - a cancel of the compare that carries a slot read
     - Decided: a cancel drops the timeout decision only, and the read
       completes with changed set, so it stays within one pass.
     - ``top_model_slot_read_command_edge``
   * - a request on an ID made untracked at the edge before
     - Without forwarding of the untracked bits the duplicate was missed.
       Decided: the untracked set's writes are forwarded like the CAM's.
     - ``top_model_untracked_back_to_back``
   * - a response one cycle after its request
     - Without forwarding of the CAM writes the response was an orphan. The
       plan's forwarding is enough, and one edge of it suffices.
     - ``top_model_response_next_cycle``
   * - a final response and a request that takes its slot at one edge
     - The model lets the payload copies return the old word when read and
       written at one edge. The RAM macros do not promise that, so the table
       writes the new payload the edge after the retiring response's read,
       and a later read that meets that write takes the new word by a bypass.
     - ``top_model_reuse_same_edge``
