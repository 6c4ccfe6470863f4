Message unit
============

The message unit (``hfh_msg``) turns the payload beats of direct packets into messages
on the output stream. It has six lanes, one per source, a shared store of per-channel
flags and an output scheduler. Lanes 0 to 3 take the beats of lines A, B, R and recovery,
which cannot be stalled. Lanes 4 (packets rebuilt by ``hfh_fix``) and 5 (releases of
``hfh_hold``) are the same lane module with a ready output.

Lane
----

A lane pairs each decision with the next packet in its input queue. A direct packet is
split into messages, every message is shifted so its length field lands in byte lane 0,
and its beats enter the lane buffer with their TUSER word. A discarded packet is popped
from the queue without output.

The lane (``hfh_msg_lane``) connects one module per job:

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``hfh_msg_inq``
     - input beat queue and the ends of queued packets
   * - ``hfh_msg_decq``
     - decision and check result queues, fields of the next packet, diversion marks,
       ``*_beat_ready``
   * - ``hfh_msg_split``
     - packet context, the splitter's step in each cycle, buffer write data and report
       causes
   * - ``hfh_msg_window``
     - byte window, byte shift, length field compares, output keep and frame mask (inside
       ``hfh_msg_split``)
   * - ``hfh_msg_lbuf``
     - lane buffer with its head and cut-through offer
   * - ``hfh_msg_done``
     - done tokens, counter events and admission reports

.. list-table:: Lane storage
   :header-rows: 1

   * - Block
     - Size
     - Built from
   * - Input queue
     - 16 beats, each with a 5-bit arrival stamp
     - flops
   * - Packet ends
     - 32 entries (beats and frame end of each queued packet)
     - flops
   * - Decision and check queues
     - 8 entries each, plus the packet context
     - ``hfh_fifo``
   * - Beat RAM
     - 512 beats of 211 bits (data, keep, last, TUSER)
     - ``hfh_ram_1r1w``
   * - Head
     - 4 beats with TUSER and stamp
     - ``hfh_fifo``
   * - Done tokens
     - 32 entries, 31 of them for reservations
     - ``hfh_fifo``
   * - Diversion marks (lanes 0 to 3)
     - 64 x {valid, epoch}
     - flops

The beat RAM holds 4,096 bytes, so two maximum messages of 1,472 bytes fit with room for
a cancel record. Each beat carries its own TUSER word, so the sideband holds one message
per RAM beat. A message takes at least one beat, so the sideband never runs out before
the RAM is full, however short the messages are. A separate descriptor FIFO would need
the same 512 entries.

Splitter
~~~~~~~~

The splitter keeps a byte pointer into the packet's beats (``poff`` plus the payload
offset) and works on a 16-byte window made of the beat under the pointer and the next
one. Every cycle it either starts a message or sends the next beat of the current one.
A start reads the length field from the window, checks it, and skips or admits the
message. An admitted message also sends its first output beat in the same cycle. The
output beat is the window shifted by the pointer's low three bits, so there is one
16-byte select by a 3-bit offset and no second shifter.

The beat that arrives in a cycle is part of the window in that cycle, while it is also
written to the input queue, which saves a cycle of latency. Beats are popped one cycle
after the pointer has passed them, which keeps the pop count off the admission path.

The field is compared, before any adder, with limits that come from registers: the
payload left (``plen``), the frame left once the packet's last beat is known, the
buffer space in bytes, and the bytes left in the window. The message length itself is
added only for the register updates. Buffer credits for an admitted message are taken
one cycle later, and the buffer subtracts the pending count from the space it reports.
The frame ends at the last beat's TKEEP, which is read from the beat in the cycle it
arrives, so bytes past it are never parsed as a length field.

One message starts per cycle and one output beat leaves per cycle. An input beat is
therefore consumed every cycle while each input beat completes at most one output beat,
for example with messages whose length is a multiple of 8. Lengths of 9 to 15 bytes need
up to 16 output beats per 9 input beats, more than the output port could send. At line
rate (0.434 beats per cycle) the splitter keeps up with every message of 4 bytes or
more. With shorter messages the input backlog grows. When 12 queued beats lie beyond the
pointer at a message start, the lane stops there, and the rest of the packet is diverted
to hold and counted as ``MSG_OVERFLOW``.

Lane buffer
~~~~~~~~~~~

A message is admitted only when the RAM has ``ceil(L / 8)`` beats not yet promised. A
beat goes straight to the head when the RAM holds nothing for the lane, otherwise it is
written to the RAM with its TUSER word and read back into the head in order. A message
that has a beat in the RAM keeps to the RAM. RAM data is written straight into the head
flops.

A direct packet reserves one beat for its cancel record when it is loaded. The
reservation is given back by a good check result. On lanes 0 to 3 the reservation also
needs two free entries in the done-token queue, one for the packet and one for a token
the packet before may push in the same cycle. A packet that writes a beat needs a token
to finish, and only the packet in the context pushes tokens, so room at its load is room
at its finish. On lanes 0 to 3 a packet that finds no room for the reservation delivers
nothing. It is diverted at its first message to send and finishes without a token, so its
context never waits for the output and the input queue keeps draining however many short
packets wait behind a stalled output. On lanes 4 and 5 the lane waits for room instead of
cutting, and ``*_beat_ready`` falls when the input queue is full or the decision queue
holds 6 entries.

The other lane queues cannot overflow. The input queue holds 16 beats and is popped as
the pointer passes, and a packet takes at least one beat, so the 32 packet ends never
run out. Decisions and check results come at most one per frame, and a frame takes at
least 8 beats.

Scheduler
---------

The scheduler sends one beat per cycle through a two-entry output register that behaves
as ``hfh_skid``, so TVALID and TDATA come from flops and ``m_tready`` reaches only the
register. Its word registers load whenever their entry is free, whether a beat is sent or
not, so the late send decision reaches only the valid flags. Lanes 0 to 3 go first.
Among them the head beat whose first byte arrived first wins, by its 5-bit
arrival stamp, and round robin order breaks ties. A beat that passed through the RAM
counts as oldest. Lanes 4 and 5 share the remaining cycles in round robin order. TID is
the lane number. Beats of different lanes interleave beat by beat, and a lane's messages
never interleave.

When no head beat is sent in a cycle, one of lanes 0 to 3 may cut through: the beat its
splitter writes in that cycle goes straight into the output register. A lane offers its
beat (``fast_valid``, with the beat on ``fast_data``) only when its head shows no beat and
its RAM and RAM read are empty, so the beat cannot pass an older beat of its own lane. The
lane is picked in round robin order from the offers, which come late in the cycle. The
head beat to send is selected before the pick, and the offered beats are combined by an
AND-OR with the one-hot pick. Cut-through is off while ``quiesce`` is high.

Every beat that bypasses the RAM is written to the head, taken or not, so the head's
write enable, pointers and count do not depend on the pick. A taken beat (``fast_pop``)
is marked in a register and popped from the head in the next cycle, and the head shows
nothing meanwhile. It is then the only entry, because a lane offers a beat only while
its head shows none.

While ``quiesce`` is high, a lane may send only the rest of a message it has started and
cancel records. Every other head beat is popped and discarded, so a cancel record behind
messages that never started still leaves before the clear.

Latency
-------

A beat that arrives at the unit in cycle t and completes an output beat leaves with the
output handshake in cycle t + 1 when it cuts through, and in t + 2 when it waits one
cycle in the head. The unit's share of the 12-cycle target is 7 cycles per byte (3 in
the receiver and 2 in the arbiter come before it), which includes waiting for the next
input beat when an output beat spans two.

.. list-table:: Measured latency, decisions with the decision-point beat
   :header-rows: 1

   * - Test
     - Traffic
     - Worst byte
     - Worst output beat after its newest input beat
   * - ``msg_latency_solo``
     - lane 0 only, line rate, every offset mod 8
     - 4
     - 2
   * - ``msg_latency``
     - lanes 0 and 2 direct in order, lanes 1 and 3 discarded, all at line rate, 400
       packets per line
     - 7 (lane 0), 6 (lane 2)
     - 5

Without cut-through the same tests measured 5 and 8 cycles per byte. With two direct
lanes at line rate and messages of 8 to 120 bytes the output is about 60% busy on
average, but at a message end each lane can complete two output beats from one input
beat, and when both lanes do so in the same cycle a beat waits for the output. With
cut-through only the test's own seed was run. Without it, 20 other seeds reached up to 9.

At the top level the latency cases measure:

.. list-table:: Top-level worst byte latency, cycles
   :header-rows: 1

   * - Case
     - Without cut-through
     - With cut-through
   * - ``same_cycle_headers``
     - 13
     - 12
   * - ``basic_ab``
     - 11
     - 10
   * - ``latency``
     - 10
     - 9
   * - ``unique_first_copies``
     - 10
     - 9
   * - ``vlan_offsets``
     - 9
     - 8
   * - ``late_bad_fcs``
     - 9
     - 8

In ``same_cycle_headers`` lines A, B and R deliver two 18-byte messages each from the
same six input beats, which makes 18 output beats from input that arrives within 12
cycles. The output is busy in every cycle of that burst, so the last beat leaves 17
cycles after the first beat can. Its byte arrived 9 cycles after the first output beat's
bytes were complete, so it takes 8 cycles more than the path from input to first output,
which is 5 cycles through the head and 4 with cut-through. The 12 is therefore met with
no cycle to spare, and only because the scheduler sends the oldest byte first. This is a
burst effect. Three lines of unique data at line rate with short messages need more
output beats than one per cycle, and then the latency grows without bound.

The critical path of the unit is the splitter path (queue read, byte select, field
compares, buffer write), which cut-through extends by the scheduler's round robin pick
over four late offers and the data select into the output register. Cut-through cannot
be dropped, because it is the cycle that keeps ``same_cycle_headers`` within 12. The
pick reaches no head register and no enable of the output word registers.
``make unit-timing UNIT=hfh_msg`` reports a worst setup slack of +30.9 ps at the slow
corner before placement (287,483 cells, 67 cells deep, no failing endpoint). The worst
path starts at a lane's packet-end queue pointer (``u_inq/pkt_rd_q``), goes through the
splitter's window and the lane's cut-through offer to the scheduler's pick, and ends in
the output register's skid word.

Two changes took the arriving beat off this path:

* ``quiesce`` is registered at the unit's input. The lanes and the scheduler see it one
  cycle late, and ``msg_idle`` rises only once the registered copy is high, so no message
  starts after the report that lets the clear begin. The copy is cleared with the
  datapath.
* The window compares the pointer with the queued beats alone, and the arriving beat is
  ORed in after the compares. The overflow cut compares both backlogs, with and without
  the arriving beat, before the beat selects one.

The diversion marks are read when a decision is paired with its packet, so they are not
on this path.

Channel flags
-------------

``hfh_msg_flags`` keeps a pending gap and a pending session bit per channel. A packet cut
as malformed or truncated sets the gap bit, and also the session bit when its first
delivered message carried the session flag and was not sent. A diverted packet sets
neither, because hold delivers the rest of it. A direct packet that delivers no message
adds its decision's gap and session flags. The channel's next admitted message takes both
bits and clears them. Each lane records the channel's bits when it starts a direct packet,
and a bad check result restores them, because the cancel record retracts everything the
packet sent. ``arb_chan_clear_valid`` and ``clear`` reset the bits. The recovered flag is
set on every message of a packet whose decision has it.

Admission reports
-----------------

Every lane reports once per direct packet, in packet order, how far admission got
(``msg_admit_*``). The report is a register, one cycle after the splitter stops taking
messages from the packet.

.. list-table::
   :header-rows: 1

   * - End of admission
     - ``divert``
     - ``index``
   * - every message admitted, skipped or none to send
     - 0
     - ``c``
   * - a message does not fit the buffer (lanes 0 to 3), or 12 input beats wait behind a
       message start
     - 1
     - that message
   * - malformed length or short payload
     - 0
     - the malformed message
   * - the frame ends inside a message
     - 0
     - that message if it was refused, the next one if it was finished with zero bytes
   * - the packet follows a diversion of its channel (lanes 0 to 3, ``follow`` 1)
     - 1
     - its skip, the first message it would have delivered

``follow`` is 0 in every row but the last.

The index counts from 0 and includes skipped messages. A packet flushed by ``quiesce``
is not reported, because the datapath clear follows.

On a diversion hold delivers the rest of the packet from ``index``, so the lane sets no
gap or session flag for it. Lanes 4 and 5 wait for buffer space and hold back their input
instead, so they never divert, and ``hfh_msg_chk`` asserts this. Their reports always
have ``divert`` 0.

``MSG_OVERFLOW`` counts every diverted packet in the table above, follow packets
included. They are not lost, so the counter shows how often the output fell behind.

Follow diversions
~~~~~~~~~~~~~~~~~

The arbiter moves E back two or more cycles after a diversion report, so later packets
of the channel may already be decided ``DIRECT`` on the same lane. They must not be
delivered ahead of the diverted messages, which hold now keeps. Each of lanes 0 to 3
therefore keeps a mark per channel (valid and epoch), and every decision of lanes 0 to 3
carries the channel's diversion epoch (``arb_dec_epoch``).

* A diversion sets the mark of its channel to the epoch of its decision.
* A direct packet whose channel mark is valid with the same epoch is a follow packet. It
  admits no message, parses nothing and reports ``divert`` 1 and ``follow`` 1 one cycle
  after it is paired with its decision, with its skip as index.
* Any packet of the channel with the other epoch clears the mark and runs as usual.
* ``arb_chan_clear_valid`` clears the mark of its channel on every lane, and ``clear``
  clears every mark.

The mark is read in ``hfh_msg_decq`` when the decision is paired with its packet, never
on the splitter or output path. A diversion sets it in the cycle its admission ends,
at least one cycle before the lane can pair its next decision, so no bypass is needed.

A mark keeps only one epoch bit, so it can outlive its diversion. When the channel's
epoch toggles twice with no packet of the channel on the lane (a later diversion on
another lane), the mark matches again and the next packet of that epoch follows. The
arbiter then applies its report as a leading diversion, so the packet is delivered from
hold and nothing is lost.

A follow packet sets no gap or session flag, as for any diversion. It delivers nothing,
so it reserves no beat for a cancel record, and a bad check result sends no cancel
record for it. Its beats are popped as they arrive, and its ``msg_done`` follows as for
any direct packet that wrote no beat, once its last beat and its check result are in.

Special cases
-------------

* Skipped messages are parsed and checked but not sent. The pointer jumps over them.
* A malformed length, or a payload that ends before ``c`` messages, cuts the packet and
  counts ``MSG_MALFORMED``.
* When a frame ends before a message that was already admitted is complete, the message
  is finished with zero bytes and the packet is cut. Such a frame has a bad frame check,
  so its cancel record follows.
* A cancel record is sent after the packet's last message once its check result is bad
  and the reservation is held. A follow packet holds none.
* ``msg_done`` pulses once the packet's last beat (or its cancel record) has been
  handshaken and its check result has been taken. A packet that put no beat in the buffer
  pulses as soon as it finishes, so pulses of one lane need not follow packet order. It
  takes the done port ahead of a retiring token, which then pulses one cycle later, so a
  run of retiring tokens never holds up the lane's context.
* While ``quiesce`` is high, the splitter finishes the message it is on and then drops
  every queued beat, decision and check result, except for a direct packet that has
  written a beat and waits for its check result. That packet keeps its context and its
  check queue until the result arrives, and a bad result writes its cancel record as
  usual. The scheduler sends the messages that the lane buffers hold and the cancel
  records. ``msg_idle`` rises when no packet waits for its check, every lane buffer is
  empty and the output register is empty (``lane_quiet`` of every lane).

Verification
------------

The unit testbench (``dv/unit/msg``) plays stimulus from a Python generator, records
every transfer and checks it against a reference model written from the interface
specification. Every test also checks the admission reports of every lane against the
model, except in the phase that a datapath or hardware reset cuts short. The bound
checker ``hfh_msg_chk`` checks the output handshake, TKEEP, cancel records, whole
messages per TID, ``msg_done`` and admission report counts, a follow report only with a
diversion and never on lanes 4 and 5, the lane buffer range and input beats lost at a
full queue. Every test runs on a fixed seed.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Covers
   * - ``msg_offsets``
     - every payload offset and message start mod 8, three length formats
   * - ``msg_skip``
     - skips, 1-byte sequence wrap, decisions after the packet's last beat
   * - ``msg_cancel``
     - bad checks after partial messages, heartbeats, truncated frames
   * - ``msg_malformed``
     - malformed lengths, short payloads, gap and session carry, channel clear, a channel
       moving to another lane
   * - ``msg_overflow``
     - buffer overflow diversions under 4,000-cycle output stalls
   * - ``msg_divert``
     - the ``msg_overflow`` stimulus on lanes 0 and 1 and the ``msg_short`` stimulus on
       lane 2 in one run: diversions at a full buffer and at an input backlog report
       their index and set no gap flag
   * - ``msg_short``
     - 1 to 3-byte messages at line rate, input backlog diversions
   * - ``msg_follow``
     - lane 0 diverts at a full buffer under an output stall, then packets of the channel
       after the buffer has drained: one and then three with the diversion's epoch (diverted
       whole from their skip, one with a bad check and no cancel record, one with the gap
       flag and one with the session flag, neither carried by a later message), the other
       epoch after each, two marked channels interleaved with an unmarked one, a channel
       clear between, and packets of the channel on lanes 1 and 2, which the mark does not
       touch
   * - ``msg_follow_clear``, ``msg_follow_reset``
     - a lane mark set before a datapath clear or a hardware reset, and packets of the
       same channel and epoch after it, delivered whole
   * - ``msg_lanes``
     - four lanes at once with discards and random backpressure
   * - ``msg_side``
     - lanes 4 and 5 at one beat per cycle with backpressure on both sides
   * - ``msg_quiesce_check``
     - datapath reset after the third message of a 12-message packet has left while its
       frame still arrives: a bad check sends its cancel record before the clear, a good
       one sends nothing more, and a bad packet on lane 2 that has delivered nothing needs
       no cancel record
   * - ``msg_quiesce``
     - datapath reset in mid-message, then traffic from the first cycle after the clear
   * - ``msg_reset``
     - hardware reset in mid-traffic, then traffic from the first cycle after it
   * - ``msg_latency``, ``msg_latency_solo``
     - the latency figures above

Every decision of lanes 0 to 3 carries a random epoch, so the overflow tests also divert
follow packets.

Mutants
~~~~~~~

Mutant M14 (a channel clear sets the pending session bit) is caught by ``msg_malformed``,
which clears a channel between a cut packet and the channel's next message. Mutant M15
(a clear or flush sets ``direct_q`` in ``hfh_msg_split``) is equivalent, because
every read of ``direct_q`` is gated by ``ctx_valid_q`` and every context load writes it.
eqy proves it with ``dv/mutants/eqy/msg_lane.eqy``, with ``direct_q`` left unmatched and
every partition proven by the ``sat`` strategy at depth 10. The proof script must copy
the ``rtl/msg`` sources into its gold and gate folders for this. On the lane with
``hfh_msg_split`` and the diversion marks it proved all 6,466 partitions in 15 minutes
with two jobs.
