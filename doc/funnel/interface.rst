Guzheng trace funnel interface specification
============================================

The trace funnel (``gz_funnel``) merges the record streams of up to 16
monitors into an on-chip trace buffer and joins their cross-trigger pairs
through a matrix of four channels, so a trigger seen by one monitor can halt
the others and freeze the buffer around the moment it fired. Software sets it
up and reads the buffer over APB4. Any source of 128-bit records that keeps
the record-stream handshake, and any trigger pair that keeps the four-phase
handshake of the monitors, can be connected. Input n's record stream,
trigger pair and halt belong to one monitor.

All ports are synchronous to ``clk_i``. There is one clock and one reset.
This note is what the ports and registers show, written to verify from.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``Inputs``
     - 2 to 16
     - 8
     - monitors connected
   * - ``Entries``
     - 1,024 to 16,384, a power of two
     - 4,096
     - buffer size in entries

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
     - clock of the monitors, 320 MHz target
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released through a two-flop synchronizer
   * - ``src_valid_i``, ``src_ready_o``
     - in, out
     - ``Inputs``
     - record stream handshake of each input
   * - ``src_data_i``
     - in
     - ``Inputs`` x 128
     - one record a beat per input
   * - ``mon_trig_i``
     - in
     - ``Inputs``
     - trigger of each monitor
   * - ``mon_trig_ack_o``
     - out
     - ``Inputs``
     - acknowledge to each monitor
   * - ``mon_halt_o``
     - out
     - ``Inputs``
     - one-cycle halt pulse to each monitor's ``halt_i``
   * - ``trig_o``, ``trig_ack_i``
     - out, in
     - 1
     - upward trigger pair, four-phase
   * - ``halt_i``
     - in
     - 1
     - halt from above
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

The vector ports carry input n in bit n, and ``src_data_i`` carries input n
in bits 128n+127 to 128n.

Time and handshakes
-------------------

We number the rising edges of ``clk_i``. Cycle k is the time between edge k-1
and edge k, so a register written at edge k shows its new value in cycle k+1.
"The state before edge k" is the state held in cycle k.

The timestamp is a free-running 64-bit counter that is zero in the first
cycle after the end of reset and increments at every edge. The timestamp of
edge k is the counter value in cycle k. The monitors count the same way, so
with a shared reset their times and the funnel's compare directly.

A record is taken from input n at an edge at which ``src_valid_i[n]`` and
``src_ready_o[n]`` are both high. The source must keep ``src_valid_i[n]`` and
the data stable until then, as the monitors do.

Entries
-------

The buffer holds ``Entries`` entries of 144 bits: a 128-bit record in bits
127:0 and a 16-bit tag in bits 143:128. Entries are written in the order in
which the merge grants them. The records of one input keep their order.
Records of different inputs keep the order of their grants, which is not the
order of their timestamps.

.. list-table::
   :header-rows: 1

   * - Tag bits
     - Field
   * - 15:14
     - kind: 0 monitor record, 1 START, 2 TRIGGER, 3 STOP
   * - 13
     - old: a monitor record taken before the capture in which it is written
       was armed
   * - 12:4
     - zero
   * - 3:0
     - input number of a monitor record, zero for the funnel's own records

The funnel writes three records of its own.

.. list-table::
   :header-rows: 1

   * - Record
     - Bits
     - Field
   * - START
     - 63:0
     - timestamp of the ARM edge
   * -
     - 64
     - applied mode, 1 for FIFO
   * -
     - 65
     - applied stop-when-full option
   * -
     - 95:80
     - ``INPUT_EN`` at the ARM edge
   * -
     - 109:96
     - applied ``POST_COUNT``
   * - TRIGGER
     - 63:0
     - timestamp of the event's sampling edge
   * -
     - 67:64
     - channels the event raised
   * -
     - 72:68
     - source: input number, 16 for ``halt_i``, 17 for the pulse command
   * -
     - 73
     - 1 for the capture trigger's record
   * - STOP
     - 63:0
     - timestamp of the stop edge
   * -
     - 65:64
     - reason: 0 post count reached, 1 DISARM, 2 full with stop-when-full
   * -
     - 127:80
     - entries written in this capture, START and this STOP included

Every bit not named in a record is zero.

Merge
-----

Each input has a skid buffer of two records. ``src_ready_o[n]`` is a
register: it is high in cycle k+1 exactly when, in cycle k, the run state
was ARMED or POST and ``INPUT_EN[n]`` was set, and after edge k the skid
buffer of input n holds at most one record. A record taken at edge k can be
granted from edge k+1 on, so one input alone streams a record every cycle.
Clearing ``INPUT_EN[n]`` stops taking records and never discards one, so
records already in the skid buffer are still granted.

At each edge the merge grants at most one entry. The requesters are the
inputs whose skid buffer holds a record in the cycle before the edge, and the
trigger-record queue, as requester number ``Inputs``, when it holds a record
in that cycle. Grants go, in this priority:

1. START, at the first edge after ARM;
2. the capture trigger's TRIGGER record, from the edge after the capture
   trigger on;
3. STOP, from the edge after the stop edge on;
4. a requester, by round robin, when ordinary grants are open.

Ordinary grants are open at an edge when the state before it is ARMED or POST
and, in FIFO mode, the buffer has room (see FIFO mode). The round robin
grants the first requester after the last one it granted, counting upwards
and wrapping from ``Inputs`` to 0. After reset and at every ARM it starts as
if requester ``Inputs`` had been granted last. A continuously valid input is
therefore granted at least once in every ``Inputs`` + 1 ordinary grants.

A record counts as taken from its input when it is granted, and
``TAKEN[n]`` counts input n's grants at the grant edge. A record that is still in a skid buffer
when a capture stops stays there, with ``src_ready_o[n]`` low, and is
granted after START of the next capture with the old tag bit set. Every
record in a skid buffer at an ARM edge is marked old. No record is taken at
an ARM edge.

An entry granted at edge g is written to the buffer at edge g+1.
``BUF_WRPTR``, ``BUF_LEVEL``, ``ENTRY_COUNT``, the wrapped flag and
``TRIG_ENTRY`` count it from edge g+1.

Cross-trigger matrix
--------------------

Events
~~~~~~

An event of input n has its sampling edge s when ``mon_trig_i[n]`` is high at
edge s and was low at edge s-1. ``mon_trig_ack_o[n]`` is ``mon_trig_i[n]``
delayed by one edge: it rises in the cycle after the funnel first sees the
trigger high, stays high while the trigger stays high and falls in the cycle
after the funnel sees it low. This is the acknowledging end of the monitors'
four-phase handshake. A rise of ``halt_i``, seen the same way, is the upward
event. A PULSE command is an event whose sampling edge is the edge that
completes its APB write. Inside reset every input is taken as low, so a
trigger that is high when the funnel leaves reset gives an event at the
first edge after the end of reset and is acknowledged from then on.

Every event has a source number: n for input n, 16 for ``halt_i`` and 17 for
PULSE.

Channels and outputs
~~~~~~~~~~~~~~~~~~~~

There are four channels. ``CHAN_IN`` c names the inputs and ``halt_i``
whose events raise channel c. A PULSE raises the channels given in its
command. A channel fires for an edge s when an event with sampling edge s
raises it. Several events at one edge fire each channel once.

Everything an event causes takes effect at edge s+4, the effect edge,
exactly 4 cycles after the sampling edge, for every event and when every
input has an event at one edge:

- ``mon_halt_o[n]`` is high in the cycle after the effect edge when a channel
  named for n in ``CHAN_HALT`` fired. It is a pulse of one cycle per effect
  edge.
- A fire of a channel in ``CHAN_OUT.capture`` is the capture trigger when the
  state before the effect edge is ARMED (see Capture).
- A fire of a channel in ``CHAN_OUT.upward`` by an event that is not from
  ``halt_i`` raises the upward trigger. Events from ``halt_i`` never raise
  ``trig_o``, whatever the masks.
- ``IRQ_STATUS.channel`` c is set for each channel that fired.
- ``EVENTS`` of the source counts the event, in every run state.
- When the state before the effect edge is ARMED or POST, each event writes
  one TRIGGER record (see Trigger records).

An event is routed with the masks applied by the last ARM at or before its
sampling edge. An event sampled up to 3 edges before an ARM is therefore
routed with the old masks, while its effect edge falls in the new capture,
where it can be the capture trigger and writes its record with a time before
START's. After reset every mask is zero and nothing is routed. An event
that raises no channel still counts and, in ARMED or POST, writes its
record.

Upward trigger
~~~~~~~~~~~~~~

``trig_o`` follows the monitors' rules. The upward pair is free at an edge
when ``trig_o`` and ``trig_ack_i`` were both low in the cycle before it. An
upward fire on a free pair sets ``trig_o`` at its effect edge. An upward fire
while the pair is not free is merged: ``TRIG_MERGED`` counts one per effect
edge. ``trig_o`` stays high until an edge at which ``trig_ack_i`` is high and
falls at that edge. A fire at the edge at which ``trig_o`` falls is merged.

Trigger records
~~~~~~~~~~~~~~~

The records of one effect edge are made in source order. The capture
trigger's record is the record of the lowest-numbered source whose event
fired a capture channel. It goes to its own register and is written ahead of
every requester. Every other record goes to the queue, which has ``Inputs``
+ 4 places. With f places free in the cycle before the effect edge, the first
f records are queued and the rest are lost. A grant at that edge does not
make room for them. At every edge at which the state before it is DISARMED or
STOPPED the queue is emptied and every record it held is lost. Lost records
are counted in ``TRIG_REC_LOST`` and set ``IRQ_STATUS.rec_lost``. Every
event whose effect edge has ARMED or POST before it therefore gives one
TRIGGER record in the buffer or one count.

The queue is one requester of the round robin, so with every input busy it
is granted once in ``Inputs`` + 1 grants, and a storm of events loses
records.

Capture
-------

Run states
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - DISARMED
     - 0
     - after reset; nothing is taken or written
   * - ARMED
     - 1
     - capturing, waiting for the capture trigger
   * - POST
     - 2
     - capture trigger seen, counting ``POST_COUNT``
   * - STOPPED
     - 3
     - capture ended, buffer frozen

ARM clears ``BUF_WRPTR``, ``BUF_RDPTR``, ``BUF_LEVEL``, the wrapped flag,
``TRIG_ENTRY`` and ``ENTRY_COUNT``, applies the shadow configuration and
enters ARMED. START is granted at the next edge and becomes entry 0.

The capture trigger takes effect at its effect edge. The state becomes POST
at that edge, the record is made in its own register, and
``IRQ_STATUS.capture`` is set. The record is granted at the first edge after
that without START to grant, and ``TRIG_ENTRY`` shows its index once it is
written. Exactly ``POST_COUNT`` ordinary grants follow it, then only STOP is
granted. The stop edge is the edge of the last of those grants, or the edge
of the record's grant when ``POST_COUNT`` is zero. Later events in POST write
TRIGGER records through the queue as ordinary entries.

At the stop edge the state becomes STOPPED, and STOP is granted at the first
later edge with no START or capture record to grant. ``IRQ_STATUS.stopped``
is set at the edge at which STOP is written to the buffer. A capture stops in
one of three ways, and when several meet at one edge the reason is the first
of:

1. DISARM in ARMED or POST, whose write edge is the stop edge;
2. the post count reached;
3. the buffer full in FIFO mode with stop-when-full.

A capture trigger at the stop edge of a DISARM or of a full buffer still
takes effect, so its record is written ahead of STOP. An ordinary grant at
the stop edge is written ahead of STOP too.

``STATUS.busy`` is set while START, the capture record or STOP waits for its
grant. ARM is refused while it is set, which in DISARMED and STOPPED can
only happen in the two cycles after a stop. An ARM can complete at the edge that writes STOP. STOP
then goes to its index of the old capture and sets ``IRQ_STATUS.stopped``,
while the ARM clears the pointers and counts, so STOP is not counted in the
new capture. ``STATUS.reason`` changes at the stop edge, with the state.

Circular mode
~~~~~~~~~~~~~

The buffer never fills. Entry i is written at index i mod ``Entries``. In
both modes the write at index ``Entries`` - 1 sets the wrapped flag, so it is
set once ``BUF_WRPTR`` returns to 0. Only circular mode uses it.
``BUF_LEVEL`` is the number of entries written since ARM, at most
``Entries``. Software reads after the stop from the oldest entry, which is at
``BUF_WRPTR`` if the buffer wrapped and at 0 otherwise.

FIFO mode
~~~~~~~~~

Software pops entries while the capture runs. We call the entries granted
and not yet freed the granted level. Entries are kept free for the capture
record and STOP: two until the capture record is granted and one after it.
The buffer has room at an edge when the granted level plus the kept entries,
in the cycle before the edge, is below ``Entries``. Without room no
ordinary grant is made, so the skid buffers fill and the inputs are held.

With stop-when-full, the capture stops at the first edge after which the
granted level plus the kept entries reaches ``Entries``. STOP then takes a
kept entry.

``BUF_LEVEL`` counts entries written and not yet freed.
``IRQ_STATUS.level`` is set at every edge after which ``BUF_LEVEL`` is above
``WATERMARK`` in FIFO mode, with ``BUF_LEVEL`` as it is after the edge and
``WATERMARK`` as it was before it.

Readout
-------

Software reads entries through five registers. A read of ``BUF_DATA0``
fetches the entry at ``BUF_RDPTR`` into a holding register and returns bits
31:0. ``BUF_DATA1`` to ``BUF_DATA3`` return bits 63:32 to 127:96 and
``BUF_TAG`` returns the tag, all from the holding register and without wait
states. The holding register is zero after reset.

A fetch is refused with ``pslverr_o``, without wait states and with nothing
moved, when in FIFO mode ``BUF_LEVEL`` is zero, or in circular mode the
buffer has not wrapped and ``BUF_RDPTR`` is not below ``BUF_WRPTR``. Otherwise
it goes as follows, with e0 the edge that ends the first cycle of the access
phase:

- ``BUF_RDPTR`` advances by one, modulo ``Entries``, at e0.
- The entry's bank (its index modulo 2) is read at e1, or at e2 when the
  buffer writes that bank at e1. Entries are written at most one a cycle and
  in turn to the two banks, so a read waits at most one cycle and never holds
  a write.
- The holding register is loaded at the edge after the bank read. In FIFO
  mode the entry is freed at that edge.
- ``pready_o`` is high in the cycle after the load, so the access phase has 3
  wait states, or 4 when the read waited.

The data is the entry as the buffer holds it after every write before the
bank read. A freed entry can be granted again at the edge after it is freed
at the earliest, so a pop always returns the data it found.

``BUF_RDPTR`` can be written when the applied mode is circular, in any run
state, to read any entry. In FIFO mode a write is refused.

Registers
---------

APB rules
~~~~~~~~~

All registers are 32 bits wide. The APB completer has no wait states except
on fetches. Writes honour ``pstrb_i``, and a byte lane that is not strobed is
written as zero to ``CMD`` and ``IRQ_STATUS``. Bits not named in a field read
as zero and ignore writes. A read returns the value in the access cycle.
``prdata_o`` has no defined value when ``pslverr_o`` is high. A value limit
below applies to the whole 32-bit word as the write would leave it, with the
lanes that are not strobed taken from the register. A
transfer completes with ``pslverr_o`` high and changes nothing when:

- its address is not listed (including ``TAKEN`` and ``EVENTS`` of inputs at
  or above ``Inputs``);
- it writes a read-only register;
- it writes ``CMD`` with a command that is refused;
- it is a fetch that is refused;
- it writes ``BUF_RDPTR`` in FIFO mode or with a value of ``Entries`` or more;
- it writes ``POST_COUNT`` with a value above ``Entries`` - 2.

The 48-bit counters and the timestamp share one holding register. A read of
a ``_LO`` word returns bits 31:0 and latches bits 47:32 (63:32 for the
timestamp) of the same value. A read of any ``_HI`` word returns the holding
register, which is zero after reset.

Commands
~~~~~~~~

A write to ``CMD`` gives one command. A write with no command bit or more
than one, or with a bit set outside 3:0 and 11:8, is refused. Bits 11:8 are
ignored by every command but PULSE. Every command
takes effect at the edge that completes its write.

.. list-table::
   :header-rows: 1

   * - Bit
     - Command
     - Allowed
     - Effect
   * - 0
     - ARM
     - DISARMED or STOPPED, ``STATUS.busy`` clear
     - see Capture
   * - 1
     - DISARM
     - ARMED or POST
     - stops the capture, see Capture
   * - 2
     - PULSE
     - any state
     - an event on the channels in bits 11:8
   * - 3
     - CLEAR
     - any state
     - zeroes ``TAKEN``, ``EVENTS``, ``EVENTS_HALT``, ``EVENTS_PULSE``,
       ``TRIG_MERGED`` and ``TRIG_REC_LOST``

Configuration
~~~~~~~~~~~~~

``CTRL``, ``POST_COUNT``, ``CHAN_IN``, ``CHAN_HALT`` and ``CHAN_OUT`` are
shadow registers. A write is accepted in every state and takes effect at the
next ARM, so a running capture never sees a half-changed setup. They read
back the written value. ``INPUT_EN``, ``WATERMARK`` and ``IRQ_ENABLE`` take
effect at once.

Where requests meet
~~~~~~~~~~~~~~~~~~~

- A hardware set of an ``IRQ_STATUS`` bit wins over a write of 1 that clears
  it at the same edge.
- CLEAR wins over a count at the same edge, so that count is lost.
- A change of ``INPUT_EN`` and a grant of the same input at one edge are
  independent: the enable acts on ``src_ready_o`` only.
- ARM and DISARM act on events as stated under Channels and outputs and
  Trigger records. An event whose effect edge is the DISARM edge still has
  ARMED or POST before it, so it writes a record, which is lost when the
  queue empties at the next edge, or, as the capture record, is written ahead
  of STOP.
- ``trig_ack_i`` and a new upward fire at one edge: see Upward trigger.
- A fetch and a write to its bank: see Readout. A pop and a write to the
  freed entry cannot meet, because the entry is granted again at the edge
  after it is freed at the earliest.
- ``BUF_RDPTR`` changes only by fetches, APB writes and ARM, which cannot
  meet because each is an APB transfer of its own.

Interrupt
~~~~~~~~~

``irq_o`` is high in every cycle in which ``IRQ_STATUS`` and ``IRQ_ENABLE``
share a set bit.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - stopped
     - STOP written to the buffer
   * - 1
     - capture
     - the capture trigger's effect edge
   * - 2
     - level
     - ``BUF_LEVEL`` above ``WATERMARK`` in FIFO mode
   * - 3
     - rec_lost
     - a TRIGGER record lost
   * - 7:4
     - channel
     - a fire of channel 0 to 3

Register map
~~~~~~~~~~~~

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
     - 0x475A4655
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
     - 0 ARM, 1 DISARM, 2 PULSE, 3 CLEAR, 11:8 pulse channels; reads zero
   * - 0x00C
     - STATUS
     - RO
     - 0
     - 1:0 state, 2 wrapped, 3 busy, 4 applied FIFO mode, 5 applied
       stop-when-full, 7:6 reason of the last stop
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - see Interrupt
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - as IRQ_STATUS
   * - 0x018
     - CAPS
     - RO
     -
     - 4:0 ``Inputs``, 11:8 log2(``Entries``)
   * - 0x01C
     - CTRL
     - RW, shadow
     - 0
     - 0 FIFO mode, 1 stop-when-full
   * - 0x020
     - POST_COUNT
     - RW, shadow
     - 0
     - 13:0 entries after the capture record
   * - 0x024
     - INPUT_EN
     - RW
     - all ones
     - one bit per input
   * - 0x028
     - WATERMARK
     - RW
     - 0
     - 14:0 level
   * - 0x02C
     - TRIG_ENTRY
     - RO
     - 0
     - 13:0 index of the capture record, 31 valid
   * - 0x030
     - BUF_WRPTR
     - RO
     - 0
     - 13:0 index of the next entry written
   * - 0x034
     - BUF_RDPTR
     - RW
     - 0
     - 13:0 index of the next entry fetched
   * - 0x038
     - BUF_LEVEL
     - RO
     - 0
     - 14:0
   * - 0x040 to 0x04C
     - BUF_DATA0 to 3
     - RO
     - 0
     - record bits 32i+31:32i from the holding register; a read of
       ``BUF_DATA0`` fetches
   * - 0x050
     - BUF_TAG
     - RO
     - 0
     - 15:0 tag from the holding register
   * - 0x060, 0x064
     - ENTRY_COUNT_LO, _HI
     - RO
     - 0
     - entries written since ARM, 48 bits
   * - 0x068, 0x06C
     - TIMESTAMP_LO, _HI
     - RO
     - 0
     - 64 bits
   * - 0x070
     - TRIG_MERGED
     - RO
     - 0
     - merged upward fires, saturating
   * - 0x074
     - TRIG_REC_LOST
     - RO
     - 0
     - lost TRIGGER records, saturating
   * - 0x078
     - EVENTS_HALT
     - RO
     - 0
     - events of ``halt_i``, saturating
   * - 0x07C
     - EVENTS_PULSE
     - RO
     - 0
     - PULSE events, saturating
   * - 0x080 + 4c
     - CHAN_IN0 to 3
     - RW, shadow
     - 0
     - inputs (bit n) and ``halt_i`` (bit 16) that raise channel c
   * - 0x090 + 4c
     - CHAN_HALT0 to 3
     - RW, shadow
     - 0
     - monitors (bit n) whose ``mon_halt_o`` pulses when channel c fires
   * - 0x0A0
     - CHAN_OUT
     - RW, shadow
     - 0
     - 3:0 capture channels, 11:8 upward channels
   * - 0x100 + 8n, 0x104 + 8n
     - TAKEN_LO, _HI of input n
     - RO
     - 0
     - records granted, 48 bits, saturating
   * - 0x180 + 4n
     - EVENTS of input n
     - RO
     - 0
     - trigger events, saturating

Bits of ``INPUT_EN``, ``CHAN_IN`` and ``CHAN_HALT`` for inputs at or above
``Inputs`` read as zero. The counters of 32 bits saturate at all ones, and
``TAKEN`` at 2^48 - 1.

Reset
-----

``rst_ni`` resets the whole funnel, which is one clock domain. The funnel
stays in reset until the second rising edge of ``clk_i`` at which ``rst_ni``
is sampled high, the end of reset. While in reset ``src_ready_o``,
``mon_trig_ack_o``, ``mon_halt_o``, ``trig_o``, ``irq_o``, ``pready_o`` and
``pslverr_o`` are low, so no port accepts a transfer. After reset the funnel
is DISARMED, the skid buffers, the queue and the buffer are empty, every
pointer, counter and status bit is zero and the registers hold their reset
values. Records in the skid buffers at a reset are lost. In the first cycle
after the end of reset an APB transfer completes normally, and a trigger high
at the first edge after the end of reset is an event at that edge.

Cascades
--------

Funnels cascade as a tree. The upward pair of a funnel (``trig_o``,
``trig_ack_i``) connects to one input of one parent (``mon_trig_i``,
``mon_trig_ack_o``), and the parent's ``mon_halt_o`` of that input drives the
funnel's ``halt_i``. A fire in the parent comes back down as a halt event,
which routes to the funnel's channels and monitors but never raises its
``trig_o``, so no trigger climbs twice and no loop can form. A child's event
reaches the parent's outputs 9 edges after its sampling edge: 4 in the child,
1 for the parent's sampling and 4 in the parent. Connections that are not a
tree are outside this specification.

The funnel has no record output of its own, so only the cross-trigger pairs
cascade. A parent's buffer can take a child's records only through a monitor
that forwards them.
