Hecho-FH interface specification
================================

Hecho-FH takes market data from three redundant lines (A, B and the radio line R) and a
recovery line, keeps per-channel sequence state for 64 channels, and delivers each
channel's messages in order on one AXI4-Stream output. Everything runs on one clock
(``clk``, 360 MHz target) with one active-low asynchronous reset (``rst_n``). This note
specifies what is seen at the ports and registers. It is written so that a testbench can
be built from it alone.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock. APB and every stream use it.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low. Release is synchronized inside.
   * - ``s_a_tdata`` ``s_b_tdata`` ``s_r_tdata`` ``s_rec_tdata``
     - in
     - 64
     - Frame bytes from the MAC receivers. Byte 0 of a beat is bits 7:0 and is first on the wire.
   * - ``s_*_tkeep``
     - in
     - 8
     - Byte enables, contiguous from byte 0. All ones except on the last beat.
   * - ``s_*_tlast``
     - in
     - 1
     - Last beat of a frame.
   * - ``s_*_tuser``
     - in
     - 1
     - Frame-check verdict, 1 means bad. Valid only with ``tlast``.
   * - ``s_*_tvalid`` / ``s_*_tready``
     - in / out
     - 1
     - Handshake. ``tready`` is high whenever the block is out of reset (a MAC cannot be stalled).
   * - ``m_msg_tdata``
     - out
     - 64
     - Message bytes, message byte 0 in bits 7:0 of the first beat.
   * - ``m_msg_tkeep``
     - out
     - 8
     - Contiguous from byte 0. All ones except on the last beat of a message.
   * - ``m_msg_tlast``
     - out
     - 1
     - Last beat of a message or a cancel record.
   * - ``m_msg_tid``
     - out
     - 3
     - Source lane (see `Message output`_).
   * - ``m_msg_tuser``
     - out
     - 138
     - Message sideband, constant over the beats of one message.
   * - ``m_msg_tvalid`` / ``m_msg_tready``
     - out / in
     - 1
     - Handshake. The sink may hold ``tready`` low for any time.
   * - ``m_req_tdata`` ``m_req_tkeep`` ``m_req_tlast`` ``m_req_tvalid`` / ``m_req_tready``
     - out / in
     - 64, 8, 1, 1, 1
     - Request frames to a MAC transmitter, same byte conventions as the inputs (see `Requests and replies`_).
   * - ``psel`` ``penable`` ``pwrite``
     - in
     - 1
     - APB3 control.
   * - ``paddr``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata`` / ``prdata``
     - in / out
     - 32
     - Write and read data.
   * - ``pready`` / ``pslverr``
     - out
     - 1
     - Transfer end and error.
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set.

Input lines
-----------

The four inputs carry Ethernet II frames without preamble and FCS. Lines A and B carry
the venue's two multicast feeds, R carries the radio feed with its FEC header, and the
recovery line carries retransmission replies. Every input is cut-through. The frame-check
verdict arrives with the last beat, after the payload has been passed on.

Frame acceptance
~~~~~~~~~~~~~~~~

A frame is parsed as follows. The first failing check decides its counter.

#. Ethernet II header, optionally followed by one 802.1Q tag (EtherType 0x8100). The
   destination MAC address is not checked.
#. EtherType 0x0800, otherwise dropped (``NOT_UDP``).
#. IPv4 with version 4 and IHL from 5 to 15. The header checksum is checked
   (``IP_CSUM``). Fragments (MF set or a non-zero offset) are dropped (``FRAGMENT``).
   A protocol other than UDP is dropped (``NOT_UDP``).
#. UDP. The UDP checksum is not checked. The UDP length must be at least 8 and fit in
   the IPv4 total length (``MALFORMED``).
#. The channel is looked up by exact match of destination IPv4 address and UDP
   destination port in the line's own 64-entry table. The lowest matching valid entry
   gives the channel number. No match drops the frame (``NO_CHANNEL``).
#. On R only, the FEC header is checked (see `Radio framing`_).
#. The venue fields are extracted at the channel's profile offsets. A payload shorter
   than the profile's first-message offset is dropped (``MALFORMED``).

The largest frame is 1,518 bytes (1,536 bytes on R). A frame whose IPv4 total length
makes it longer is dropped before its payload is passed on (``OVERSIZE``). A frame that
runs past the largest size anyway (bytes beyond the IPv4 total length) has been passed on
already, so it is treated as a frame with a bad frame check and counted ``OVERSIZE``. A
frame that ends before its UDP length is complete is treated as a frame with a bad frame
check (``TRUNCATED``). Bytes after the UDP payload (Ethernet padding) are ignored. A
message cut by a truncated frame may be delivered with filler bytes, because its cancel
record follows.

A frame that ends before a check can be decided is counted ``TRUNCATED``. ``FCS_BAD``
counts every frame with a bad verdict, including frames discarded while the block is
disabled. On R, a UDP payload shorter than the FEC header is dropped (``FEC_HDR``). R
frames with a VLAN tag or IP options are parsed like any other, within the 1,536-byte
limit.

A frame dropped for a reason found before its UDP payload starts is never seen
downstream. A frame dropped at field extraction, a truncated frame and a frame with a
bad frame check are seen downstream only as described in `Ordering and delivery`_.

Channel tables
~~~~~~~~~~~~~~

Each line has its own table, so the same channel can be reached by different
addresses on A, B, R and recovery. The entry index is the channel number. An entry
matches only while its valid bit is set.

Venue profiles
--------------

A channel selects one of eight profiles in its ``CHAN_CFG`` register. A profile gives the
offsets, widths and byte order of the venue header fields, counted from byte 0 of the
venue payload (the UDP payload on A, B and recovery, the bytes after the FEC header on
R).

.. list-table::
   :header-rows: 1

   * - Field
     - Offset
     - Width
     - Byte order
     - Notes
   * - Session
     - 0 to 63
     - 0 to 10 bytes
     - as received
     - Width 0 means the channel has no session. Compared as a byte string.
   * - Sequence
     - 0 to 63
     - 1 to 8 bytes
     - big or little endian
     - First sequence number s of the packet. A width field of 0 or 9 to 15 is taken as 8, so the field is the eight bytes at its offset.
   * - Message count
     - 0 to 63
     - 0 to 2 bytes
     - big or little endian
     - Number of messages c. Width 0 means every packet holds one message.
   * - First message
     - 0 to 64
     - n/a
     - n/a
     - Offset of the first message.
   * - Message length
     - at the start of every message
     - 1 or 2 bytes
     - big or little endian
     - Counts the bytes after the field, or the whole message when ``LEN_INCL`` is set.

Every field must end at or before the first-message offset. A profile that breaks this
rule gives undefined field values but never hangs the block.

Sequence numbers count messages, so message i of a packet (i from 0) has sequence
s + i. Sequence arithmetic and compares are serial-number arithmetic modulo 2^(8w),
where w is the profile's sequence width in bytes (a width outside 1 to 8 is taken as 8). A sequence exactly half the space away counts
as behind. The sequence reported on the output
is zero-extended to 64 bits.

A packet with count 0 is a heartbeat. When ``EOS_EN`` is set, a packet whose count
equals ``EOS_VAL`` is an end-of-session packet and holds no messages. With ``EOS_VAL``
0, a packet with count 0 is an end-of-session packet. Both carry the
next sequence number the venue will send.

A message's length field is part of the message and is delivered with it. A message
whose length runs past the end of the venue payload, or whose length is smaller than
its own field when ``LEN_INCL`` is set, is malformed: it and the remaining messages of
the packet are not delivered (``MSG_MALFORMED``), and the channel's next delivered
message carries the gap flag. A payload that ends before c messages are found is
treated the same way.

Every profile resets to the MoldUDP64 layout: session at 0 (10 bytes), sequence at 10
(8 bytes, big endian), count at 18 (2 bytes, big endian), first message at 20, 2-byte
big-endian length not counting itself, end of session at count 0xFFFF.

Radio framing
-------------

Every R packet starts its UDP payload with a 16-byte FEC header. Multi-byte fields are
big endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0
     - type and position
     - Bit 7 is the type (0 data, 1 parity), bit 6 is sent as zero and ignored on receive, bits 5:0 are the position p in the block.
   * - 1
     - k
     - Data packets in the block, 1 to 63.
   * - 2
     - n
     - Packets in the block, k + 1 to 64, with n - k at most 16.
   * - 3
     - block
     - Block number, modulo 256 per channel.
   * - 4 to 11
     - sequence
     - Venue first sequence of the packet. For parity, that of the block's first data packet.
   * - 12 to 13
     - count
     - Venue message count of the packet. For parity, that of the block's first data packet.
   * - 14 to 15
     - header CRC
     - CRC-16/CCITT-FALSE (polynomial 0x1021, initial value 0xFFFF, no reflection) of bytes 0 to 13.

A header with a bad CRC, with k or n out of range, or with p not below n, drops the
packet before anything uses it (``FEC_HDR``). A data packet (p below k) carries the venue
payload after the header, and its venue sequence and count must equal the header's,
otherwise it is dropped (``FEC_MISMATCH``). A parity packet (p from k to n - 1) carries
1,478 parity bytes after the header and is counted (``PARITY``). A type bit that
disagrees with p against k is a bad header. R frames are not VLAN tagged and carry no IP
options, so the largest radio frame is 14 + 20 + 8 + 16 + 1,478 = 1,536 bytes. Longer R
frames are dropped as oversize.

Codeword layout (FEC)
~~~~~~~~~~~~~~~~~~~~~

Byte i of every packet of a block forms column codeword i, for i from 0 to 1,477. A data
packet's column bytes are its venue payload, zero padding to 1,472 bytes, its payload
length as a 16-bit big-endian value (bytes 1,472 and 1,473), and the CRC-32 (IEEE 802.3)
of its venue payload, big endian (bytes 1,474 to 1,477). A parity packet's 1,478 bytes are
the parity symbols of the columns. Position p is the coefficient of x^(n-1-p), so each
column is a systematic Reed-Solomon codeword with the data first. The field is GF(2^8)
with polynomial x^8+x^4+x^3+x^2+1 and primitive element alpha = 0x02. The generator
polynomial has the roots alpha^b to alpha^(b+n-k-1), where b is the ``FEC_B`` register.

Positions and rebuild (FEC)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every received copy of a block's position enters that block's syndromes exactly once,
whichever line it came on. R copies carry their position. A and B copies are placed by
rules that hold whichever line leads:

* Per channel, a tracker holds the block, its next position and the sequence expected
  there. It advances on the first copy, from any line, whose s equals that sequence.
* An R header sets the tracker only when the tracker is invalid or behind R. An R copy
  behind the tracker is placed by its own header and does not move the tracker.
* For every live block the first and end sequence of each known position is kept. An A
  or B copy that the tracker cannot place is placed where its s equals the end of a known
  position or its s + c equals the start of one. For example, with k = 16, n = 20 and R
  leading but losing positions 3, 5, 7, 9 and 11, A's copies of 3, 5, 7 and 9 are placed
  from their neighbours, so 19 positions are in and position 11 is rebuilt.
* A copy that cannot be placed is not added, and its position counts as not received.
* A block's last finished block number is kept per channel. A finish report of a block
  that is not later than the recorded one (block numbers compared modulo 256, a later
  block being 1 to 127 ahead) leaves the record unchanged. Positions of that block or an older one are
  discarded without taking a slot.

A rebuild does not wait for another block's rebuild. When a block freezes while the
rebuild datapath is busy with another block, the datapath switches at the next word
boundary, and every slot keeps its own rebuild buffer, word index and CRC state, so the
interrupted packet resumes where it stopped. The first rebuilt beat of every block
leaves the correction datapath within 64 cycles of the completion of its k-th position,
and later beats follow at 8 bytes a cycle. The time runs from the input handshake of the
last beat of the position that completes the block's k-th to the cycle the block's first
rebuilt word leaves the dot-product datapath of hfh_fix. A rebuilt packet is injected only
after its whole length and CRC-32 have been checked, so its first output beat comes later.

On the slow path every column is decoded with the lost positions as erasures and the
suspect copies as received values, using all n - k - e syndromes left after the e
erasures. A column passes when some codeword differs from it in at most
floor((n - k - e) / 2) positions that are not erased, and is then corrected to that
codeword. Otherwise it fails and its block counts ``DECODE_FAIL``, so a column whose
corrected value is not a codeword always fails, for every n - k - e. With n - k - e = 0
every column passes as received, because the erasures take all the parity.

A rebuilt packet is released when its length and CRC-32 pass and no failed slow-path
column lies below its length or in its trailer. A failed column that lies only in the
zero padding does not stop it. A packet that is not released is reported to the gap unit
for retransmission.

A suspect data packet that the slow path decodes is released on the same terms, on lane 4
with the recovered flag, and counts ``REBUILT``, but only when n - k - e is at least 1. Its
trailer was computed by its receiver from the bytes that arrived, so only the syndromes
left after the erasures can find its errors. With n - k - e = 0 none is left, and every
suspect data packet of the block is reported for retransmission like a packet with a
failed column and counts ``CRC_FAIL``. The lost data packets of that block are rebuilt and released
when their own CRC-32 passes. The fast path erases its suspects and rebuilds them from the
other positions, trailer included, so their CRC-32 checks them as it checks a lost packet.

Ordering and delivery
---------------------

The block keeps for every channel the next expected sequence E, the current and the
previous session, and at most one pending winner (a delivered packet whose frame check
has not arrived). A packet with first sequence s and count c is decided when its header
fields are complete:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Session is the channel's previous session
     - Dropped (``OLD_SESSION``).
   * - Channel has no state yet (after any reset)
     - Delivered from its first message when it can go direct, and held otherwise. E becomes s + c. Its first message carries the session flag.
   * - Session is new (neither current nor previous)
     - Session switch (see `Sessions`_).
   * - s + c <= E and s not ahead of E
     - Duplicate, dropped (``DUPLICATE``).
   * - s <= E < s + c, no pending winner, and no packet of the channel in a lane other than this line's
     - Delivered direct on its own line's lane. The first E - s messages are skipped. The pending winner records d = E, the end s + c, and the line. E becomes s + c.
   * - s > E, or a pending winner, or a packet of the channel in another line's lane
     - Held (see `Ordering with the hold store`_).

Every outcome that delivers a packet direct, including the first packet after a reset
and a session switch, needs no pending winner and no packet of the channel in another
line's lane. Otherwise the packet is held.

A heartbeat or end-of-session packet delivers nothing. It never gives a channel state
and never switches its session, and it never moves E by itself. In the current session,
one whose s is beyond E is held as a packet without messages [s, s) (see `Ordering with
the hold store`_). The span [E, s) is then a range like any other, with its skew window,
FEC wait, requests and release, so a slower line's copy of the skipped messages is
delivered without the gap flag. Otherwise it changes nothing. Its failure sends no cancel
record. Heartbeat and end-of-session packets are counted only by ``HEARTBEAT`` and ``EOS``, never by the outcome counters
(``DIRECT``, ``DUPLICATE``, ``OLD_SESSION``, ``HOLD_DROP``).

Decision order
~~~~~~~~~~~~~~

A packet's decision point is the input beat that holds the last byte of its venue header,
which is venue payload byte (first-message offset - 1), or the last byte of the UDP
header (of the FEC header on R) when the first-message offset is 0. For a radio packet
with a bad FEC header and for a parity packet it is the beat that holds FEC header byte
15. For a frame that ends before its decision byte it is the last beat. Its frame check takes
effect at its last beat. Headers and frame checks of all lines are applied in the order
of the cycles of those beats, each a fixed number of cycles later. Within one cycle,
frame checks are applied first and then headers in the line order A, B, R, recovery, so
for one channel the first of that order wins and the others see the updated E. A
packet's own header is always applied before its own frame check. A frame check that
arrives in the same cycle as its own header is applied right after that header, before
the next line's header.

A direct packet counts as in its lane from its decision until the later of its frame check
and the output handshake of its last beat (of its cancel record when it has one). Because
that end depends on output backpressure, an outcome that hinges on it within 4 cycles is
timing-dependent, and either outcome is correct.

Late frame check
~~~~~~~~~~~~~~~~

A good frame check of the pending winner clears it. A bad frame check of the pending
winner makes its lane send a cancel record after the packet's last delivered message,
for [d, s + c), or up to where the lane stopped when the rest went to hold, and E returns
to d. Hold releases nothing of a packet whose rest it holds before that packet's check. The bad frame's s + c is never used again, so a
corrupted sequence or count field leaves no state behind. The next copy from any line is
then decided against E = d. A packet that started a session (a new session, or the
first packet after a reset) has d = s, and its bad check returns the channel to the
state it had before the packet, E included. A bad check of a packet that was dropped or is still held
has no effect on the output.

Sessions
~~~~~~~~

A session is switched only by a packet whose frame check is good. The first packet of a
session not seen before is held until its check is good, the old session's ranges are
released and its held packets drained, and then it is delivered with the session flag on
its first message (see `Ordering with the hold store`_, Sessions). A corrupted session
field in a bad frame therefore costs only that packet. Packets of the old session that
arrive after the switch are dropped as previous-session packets.

Ordering with the hold store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules refine the table above wherever a packet is held. They were settled in the
Murphi models (``doc/protocol_models.rst``), which found two faults in earlier wording.

Decisions:

* A packet with s + c <= E that overlaps the pending winner's [d, s + c) is kept in hold
  as its shadow. This applies to a copy arriving on a line and to a held copy that hold
  offers, and to every kind of pending winner: a packet delivered direct, a packet
  released from hold and the first packet after a reset (d = s). Any other packet with
  s + c <= E is dropped. Every other packet of the current session that cannot go direct
  is held.
* The pending-winner record keeps d, s + c, the line, and the gap and session flags its
  first message carried. A bad check restores those flags with E, so a replacement copy
  carries them again.
* A good check frees the winner's shadows. A bad check turns every shadow whose check is
  open or good into a held packet. Held packets are offered lowest sequence first. A
  packet released from hold after its check passed is never a pending winner.

Ranges:

* The ranges of a channel are the holes between E and the held packets of the current
  session. A range ends at the first sequence of a held packet and starts at E or at the
  end of a held packet. A packet whose check fails is freed at once, so its fields never
  bound a range.
* A range is tentative until any held packet beyond it passes its check, and then it is
  real. When a held packet fails, its span joins the ranges on either side. A range with
  no held packet beyond it is withdrawn. The gap unit sees a range only once it is real,
  so a tentative range is never timed, requested or released, and a held packet whose
  check is still open bounds no range that the gap unit sees.
* A held packet whose check is still open is offered as soon as no range lies before it,
  and it may be released while it is still arriving. It is then the channel's pending
  winner.
* Only a real range is declared, requested or released. Only the head range is
  released, and not while the channel has a pending winner or a packet in the lane of
  line A, B, R or recovery, because that lane can still divert the packet and move E
  back. A release sets E to the range end and flags the next message as a gap.
* When a held packet is placed whose end lies a quarter of the sequence space or more
  ahead of E (from 2^(8w-2) to 2^(8w-1) - 1 messages for a w-byte sequence field), the
  channel's oldest real range is released at once, as if its time had run out. E then
  never falls half the sequence space behind a held packet, unless a single packet spans
  more than a quarter of it.
* A channel has at most four ranges, and they are its four lowest holes. A held packet
  that would need a further range is parked. Parked packets bound no range, so the gap
  unit never sees the holes before them, and every parked packet lies beyond every held
  packet of the channel that is not parked. A held packet below the highest of those, or
  at or behind E, that finds the four ranges taken and joins none of them, takes the place
  of the highest held packets, and they are parked instead.
* A channel keeps its parked packets in up to 60 runs, each a run of parked packets with
  no hole between them. It therefore keeps received packets across up to 64 holes beyond
  E (four ranges and 60 parked holes). FEC of the four blocks in flight can fill at most
  4 x 16 = 64 holes, so a received packet is kept while FEC can still fill every hole
  before it, however those holes fall among the open blocks of the channel. A parked packet that continues a run, or that
  closes the hole between two runs, joins them. One that lies inside a run is freed as a
  duplicate.
* When a packet is parked in a new hole, the channel's oldest real range is released at
  once, unless it waits for FEC (``FEC_EN`` set, a block of the channel in flight and no
  FEC failure reported for it) or a reply (it is requested, or an FEC failure was reported
  for the channel while it was real), and then nothing is released. Any other oldest real
  range is released, even while it is still in its skew window or when it is the lower
  part of a range that a packet split. This bounds how long the parked packets, which have
  no timers of their own, wait behind the four ranges.
* Whenever the channel has room for another range, its lowest parked run is placed
  again, and the hole before it becomes a range, real at once, with its skew window and
  timers starting then. This also holds for held packets that were parked to make room
  for a lower packet and are placed again, so the range before them starts its timers
  afresh. The parked packets are then offered like any held packet. A release therefore
  never moves E past a parked packet.
* A packet that FEC rebuilds for a parked hole is parked like any other, so a block that
  FEC completes is delivered whole, without the gap flag and without a request, however
  its holes fall between ranges and parked runs.
* When FEC fails for a block whose holes are partly parked, its four lowest holes are
  requested or released as any range, and the parked holes become ranges four at a time as
  the ranges below them close. Each such range waits its own skew window, and while a
  block of the channel is in flight it can wait up to ``FEC_WAIT`` for FEC again (see
  `Requests and replies`_).
* A held packet is dropped and counts ``HOLD_DROP`` when it would be a sixty-first run,
  when it reaches beyond the end of the parked run above it, and when it is a shadow at
  or behind E that needs the range of the highest held packets while the channel has 60
  runs. In the last case the highest held packets are dropped instead, and count once.
* Hold offers a packet only when no range lies before it.
* A held heartbeat or end-of-session packet bounds a range like any held packet. Hold
  offers it once the range before it is filled or released, and the arbiter answers
  ``DISCARD``, so nothing of it is delivered.

Sessions:

* A packet of a session that is neither current nor previous is held. The session
  changes only when a held packet of that session passes its check. If it fails, it is
  freed and nothing changes.
* While a session waits this way, a packet of a third session (neither current, previous
  nor waiting) is dropped and counted ``OLD_SESSION``. Once every held packet of the
  waiting session has failed its check, the channel forgets it, and the next unseen
  session may wait in its place.
* The first packet after a reset is decided as in the table of `Ordering and delivery`_.
  It goes direct when no packet of the channel is in another lane, and a bad check
  returns the channel to no state. If it has shadows whose check is open or good, they
  become held packets of the channel, and the channel's other held packets stay held
  behind them. Hold offers the lowest of them, and its grant is decided as the first
  packet after a reset: it is delivered from its first message with the session flag and
  without the gap flag, d = its s, and E becomes its s + c. A promoted shadow that fails
  before its grant gives way to the next. A shadow that hold could not keep (no free page
  in the store) does not count as a shadow, so after the bad check of any other winner the
  span it would have filled is a range, as for a lost packet. With no shadow left, the
  channel's held packets are freed and the next packet from any line is again a first
  packet.
* A first packet after a reset that cannot go direct is held in the same way. The channel
  takes its state (E = s + c) and waits for its grant. If its check fails, or hold cannot
  keep it (no free page in the store), the channel returns to no state and its other held
  packets are freed. The rest of a first packet that a lane diverts at its first message
  waits for its grant in the same way, with E moved back to s as for any diversion.
* While a channel waits for the grant of a held first packet or of a promoted shadow, a
  packet of another session is decided as in the table of `Ordering and delivery`_, as if
  the first packet had gone direct. A packet of the previous session is dropped and counted
  ``OLD_SESSION``. A packet of a session neither current nor previous waits as a new
  session and is held, so once its check passes it is delivered after the first packet,
  with the session flag. Whether a lane diverts the first packet therefore never changes
  which packets are delivered.
* Every good shadow that hold keeps counts towards the promotion, whether it came from a
  line, from a rebuilt packet or from an offer answered ``SHADOW``. A promotion ends
  without a grant only when no such shadow is left.
* When a lane diverts a first packet after a reset at its first message while a session
  switch waits or drains, the session flag stays pending and goes on the channel's next
  delivered message.
* On that good check, the current session becomes the previous one and the old
  session's ranges are released. The old session's held packets then drain in order,
  and all new-session packets are held while they do.
* When no old packet is held, no winner is pending and no packet of the channel is in
  the lanes, E takes the first sequence of the lowest held new-session packet whose check
  has passed, once no held new-session packet below it has an open check. Its first
  message carries the session flag.

Arbiter pipeline:

* The decision stage sees every write of the previous cycle through a bypass (E, the
  pending winner and its flags), whether it came from a header, a frame check, a hold
  grant or a range release.
* Hold offers and range releases take cycles with no line event.
* The count of a channel's packets in the lanes may be read one cycle late, because
  that can only make it read high.

Output lanes
~~~~~~~~~~~~

Each source has its own lane: A (TID 0), B (1), R (2), recovery (3), rebuilt packets
(4) and hold releases (5). Within a lane a message is contiguous and ends
with TLAST, and messages leave in the lane's order. Beats of different lanes interleave
beat by beat. A channel's messages are in sequence order across lanes, because a
channel has packets in at most one lane at a time.

A lane buffer takes a message only if the whole message fits. On lanes 0 to 3, a message
that does not fit, or that starts while 12 input beats wait behind it, is not delivered,
and the rest of its packet goes to hold, which delivers it from that message. The lane
counts it as ``MSG_OVERFLOW`` and sets no gap flag for it. A packet on lanes 0 to 3 that
arrives while 31 packets of its lane wait to finish on the output is diverted the same way
from its first message. Lanes 4 and 5 hold back their input until the message fits, so
they never pass a packet to hold.

Packets of the channel that lanes 0 to 3 already hold behind a diverted packet are
diverted whole, from their first message not skipped, so hold delivers them after the
diverted messages. Such a packet sends nothing, not even a cancel record when its check
fails, and counts as ``MSG_OVERFLOW``.

The rest of a diverted packet continues where its lane stopped. Its first message
carries the gap flag only when the lane delivered none of the packet's messages and the
packet's first message was to carry it.

Message output
--------------

.. list-table::
   :header-rows: 1

   * - TUSER bits
     - Field
     - Description
   * - 5:0
     - channel
     - Channel number.
   * - 69:6
     - sequence
     - Sequence of the message, zero-extended. For a cancel record, the first cancelled sequence d.
   * - 133:70
     - timestamp
     - Value of the time counter when the first beat of the packet's frame was accepted. For a rebuilt packet, the time counter in the cycle its length and CRC-32 check passes.
   * - 134
     - recovered
     - The message was rebuilt by FEC or came on the recovery line.
   * - 135
     - gap
     - Messages of this session between the channel's previous delivered message and this one will never be delivered.
   * - 136
     - cancel
     - This transfer is a cancel record.
   * - 137
     - session
     - First message of a session on the channel, including the first message after any reset.

A message is the bytes from its length field to its end, starting in byte lane 0. A
message of L bytes takes ceil(L / 8) beats, and its last beat has the low L mod 8 (or 8)
bytes kept.

A cancel record is one beat with TLAST, TKEEP 0xFF, the cancel flag, the channel in
TUSER, d in the sequence field, the cancelled packet's timestamp, and the exclusive end
sequence zero-extended in TDATA: the exclusive end of the messages its lane delivered,
s + c, or where the lane stopped when the rest went to hold. TID is the lane of the cancelled packet. It
retracts every message of that channel with a sequence from d up to that end that was
delivered before it. Those sequences will be delivered again if a good copy arrives, and a gap is
flagged otherwise. The sink treats the channel's last delivered sequence as d - 1 after a
cancel record. A cancel record that retracts the first message of a session returns the
sink to the previous session and to that session's last delivered sequence.

The gap and session flags are never set on a cancel record, and a message with the
session flag never has the gap flag. The recovered flag is set
on every message of a packet rebuilt by FEC or received on the recovery line. When a
message that carries the session or gap flag is not delivered (its packet was cut), the
channel's next delivered message carries the flag. After a cancel record, the channel's
pending gap and session flags are what they were before the cancelled packet.

A message already started on the output when its frame turns out truncated is
completed with zero bytes, and the cancel record follows because the frame check of a
truncated frame is bad. A packet that finds no room in its lane buffer for its cancel
record delivers nothing, so no cancel record is needed for it.

Timestamps
~~~~~~~~~~

The time counter is 64 bits wide and adds ``TIME_INC`` every cycle. With the reset
increment 0x0002C71C, the unit is 2^-16 ns at 360 MHz. Software may load the counter
through ``TIME_LO`` and ``TIME_HI``.

Latency
~~~~~~~

With the output ready, with the other lines at line rate carrying copies, or at most one
other line carrying first copies at the same time, each byte of an in-order packet
that arrives first on its line leaves the output at most 12 cycles after the input
handshake of the beat that carried it. We measure it per byte, as the cycle of the output
handshake of the beat that carries the byte minus the cycle of the input handshake of
the beat that brought it, and report the maximum over all bytes. Header bytes that are
not part of a message are not counted.

Requests and replies
--------------------

A request is an Ethernet II, IPv4, UDP frame built from registers. The payload is a
MoldUDP64 request: the channel's current session (10 bytes, zero-padded at the end when
the profile's session is shorter), the first missing sequence (8 bytes, big endian) and
the message count (2 bytes, big endian). The IPv4 header checksum is computed, the UDP
checksum is zero, and the source and destination come from the ``REQ_*`` registers and
the profile's recovery server address. Replies arrive on the recovery line as ordinary
venue packets and are matched to channels through the recovery line's table.

A range is declared when it is real and ``SKEW_WINDOW`` has passed. On a channel with
``FEC_EN`` set and a block in flight it then waits up to ``FEC_WAIT`` for FEC, and
otherwise it is requested at once. A range is requested again every ``REQ_RETRY``
cycles until it closes, and after ``RETRY_LIMIT`` requests it is released with the gap
flag. With ``RETRY_LIMIT`` 0 it is released where it would be requested. A range is also
released ``GAP_TIMEOUT`` cycles after its declaration and ``HOLD_TIMEOUT`` cycles after it
became real. A range is never released before it is declared, except when the hold store
is full, when a packet is parked in a new hole and the channel's oldest real range waits
neither for FEC nor for a reply, or when a session switch releases it. Timers are checked in turn, so each of
these times may be late by up to 260 cycles.

The request names the range's first missing sequence and its length, at most 65,535
messages. Request frames leave at least ``REQ_RATE`` cycles apart, counted from first beat
to first beat. With ``m_req_tready`` high and the rate limit not holding it back, the first
beat of a request leaves within 32 cycles of the cycle the gap unit decides to request it.
That cycle is internal to the gap unit, which names it ``gap_req_decide_valid`` for
testbench probes. With the output ready, requests that wait behind others leave back to
back, 8 cycles per frame.

The IPv4 header has identification 0, the DF flag set and TTL 64, and the frame is 62
bytes. A register write during a request frame does not change it, because the frame
uses the ``REQ_*`` values of the cycle its build started.

A recovery-line data packet is a reply when its channel has an outstanding request. A
request is outstanding from the cycle the request unit takes it until its range closes,
and then for one to two ``REQ_RETRY`` periods more, so that every packet of a
multi-packet reply and a reply that arrives after FEC or a line copy filled the range
still find it. A reply is decided like a packet of any line. An accepted reply counts
``REPLIES``. A reply discarded as a duplicate counts ``REPLIES_LATE`` and ends its
channel's requests whose ranges have closed. A recovery-line data packet of a channel with no outstanding request is discarded
(``REPLIES_UNMATCHED``) unless ``CTRL.REC_UNSOLICITED`` is set. Channels that share a
profile without a session cannot be told apart by the recovery server, so software
enables retransmission only where the profile has a session.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Started by
     - Effect
   * - Hardware
     - ``rst_n`` low
     - Every register and every unit returns to reset. All ``s_*_tready`` are low until three cycles after ``rst_n`` rises, and ``pready`` is low until two cycles after. Outputs are idle.
   * - Datapath
     - ``CTRL.SW_RESET`` written 1
     - The block stops admitting packets. Every receiver finishes the frame it is in, and that frame's check is applied as usual, so a packet delivered before the write whose check fails is retracted by its cancel record. Every lane sends the messages its buffer holds, the one it is writing at the write included, and then only cancel records. When every receiver has finished the frame it was in at the write, every lane has sent its cancel records, and the output and the request output are between frames, every unit but the register file is cleared, and ``s_*_tready`` is low for the 16 clear cycles. Then ``CTRL.SW_RESET`` reads 0 again and ``IRQ_STATUS.DP_RESET_DONE`` is set. Registers, tables and counters keep their values. A frame that starts after the write is never delivered, and the clear may cut it.
   * - Channel
     - ``CHAN_RESET`` written with ``GO``
     - ``tready`` is not touched. The channel's packets already in the output lanes finish, with their cancel records if their checks fail. New packets of the channel are dropped (``CHAN_RESET_DROP``). When none of the channel's packets is in flight, its state is cleared (E, sessions, pending winner), ``CHAN_RESET.BUSY`` falls and ``IRQ_STATUS.CHAN_RESET_DONE`` is set.

After a datapath reset every receiver discards beats up to and including the next
``tlast`` unless the reset ended between frames, so a frame cut by the reset is never
parsed. Reset ends in cycle r + 2, where r is the first cycle in which ``rst_n`` is
sampled high. ``s_*_tready`` rises in cycle r + 3, and an APB transfer whose
setup phase is in cycle r + 2 completes as at any other time (in r + 3, or in r + 4 for a
channel status read). A setup phase
before r + 2 falls in reset and is not seen, so its access phase takes one wait state.
The receivers cannot see where a MAC is in its frame across a hardware reset,
so the MACs must be reset with the block, and after a hardware reset the first beat is
taken as a frame start. No
input accepts a transfer while the logic behind it is in reset. A transfer in the first
cycle after a reset ends is accepted normally.

Register map
------------

Registers are 32 bits. Unused bits read 0. An access to an unmapped address completes
with ``pslverr`` high, reads 0 and writes nothing. A write to a read-only register
completes without ``pslverr`` and changes nothing. ``COUNTER_CLEAR`` reads 0. A
``CHAN_RESET`` write without ``GO`` stores the channel and starts nothing. Reads of most registers complete with no
wait state. Channel status reads take one wait state.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x48464831
     - Identification.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - Major in 31:16, minor in 15:0.
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``: lines accept packets. While 0, every frame is accepted and discarded at the receivers (``DISABLED``). 1 ``SW_RESET``: write 1 to start a datapath reset, reads 1 until it is done. Writing 0 has no effect. 2 ``REC_UNSOLICITED``: while 0, a recovery-line data packet of a channel with no outstanding request is discarded and counted ``REPLIES_UNMATCHED``. While 1 it is decided like a packet of any line.
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - 0 datapath reset busy. 1 channel reset busy.
   * - 0x0010
     - ``CHAN_RESET``
     - RW
     - 0
     - 5:0 channel. 31 ``GO`` when written, ``BUSY`` when read. A write while busy is ignored and ends with ``pslverr``.
   * - 0x0014
     - ``TIME_INC``
     - RW
     - 0x0002C71C
     - Time counter increment per cycle.
   * - 0x0018
     - ``TIME_LO``
     - RW
     - 0
     - Read returns the low word and latches the high word for the next ``TIME_HI`` read. Write stores the low word to load.
   * - 0x001C
     - ``TIME_HI``
     - RW
     - 0
     - Read returns the latched high word. Write loads {written value, stored low word} into the counter.
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``DP_RESET_DONE``, 1 ``CHAN_RESET_DONE``, 2 ``HOLD_DROP``, 3 ``MSG_OVERFLOW``, 4 ``PARSE_ERROR`` (any receiver drop other than ``NO_CHANNEL`` and ``DISABLED``), 5 ``CANCEL``, 6 ``STALE`` (set when any bit of ``CHAN_STALE_LO`` or ``CHAN_STALE_HI`` rises), 7 ``DECODE_FAIL``, 8 ``SLOT_SHORTAGE``.
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``.
   * - 0x0028
     - ``COUNTER_CLEAR``
     - WO
     - n/a
     - Any write clears every counter.
   * - 0x0030 to 0x00BC
     - hold, gap, FEC and request settings
     - RW
     - n/a
     - Listed in `Registers of the hold, gap, FEC and request units`_. 0x00C0 to 0x00FC are unmapped.
   * - 0x0100 + 4 ch
     - ``CHAN_CFG``
     - RW
     - 0
     - 2:0 profile. 8 ``FEC_EN``: the channel's blocks on R are protected by FEC.
   * - 0x0400 + 0x20 p
     - ``PROF_SESSION``
     - RW
     - 0x00000A00
     - 7:0 offset, 11:8 width.
   * - 0x0404 + 0x20 p
     - ``PROF_SEQ``
     - RW
     - 0x0000080A
     - 7:0 offset, 11:8 width, 16 little endian.
   * - 0x0408 + 0x20 p
     - ``PROF_COUNT``
     - RW
     - 0x00000212
     - 7:0 offset, 9:8 width, 16 little endian.
   * - 0x040C + 0x20 p
     - ``PROF_MSG``
     - RW
     - 0x00000214
     - 7:0 first-message offset, 9:8 length width, 16 little endian, 17 ``LEN_INCL``.
   * - 0x0410 + 0x20 p
     - ``PROF_EOS``
     - RW
     - 0x0001FFFF
     - 15:0 ``EOS_VAL``, 16 ``EOS_EN``.
   * - 0x1000 + 0x400 line + 8 e
     - ``TBL_ADDR``
     - RW
     - 0
     - Destination IPv4 address of entry e of line (0 A, 1 B, 2 R, 3 recovery).
   * - 0x1004 + 0x400 line + 8 e
     - ``TBL_PORT``
     - RW
     - 0
     - 15:0 destination UDP port, 31 valid.
   * - 0x2000 + 0x40 line + 4 i
     - line counters
     - RO
     - 0
     - Counter i of a receiver (table below).
   * - 0x2100 + 4 i
     - block counters
     - RO
     - 0
     - Counter i of arbitration and output (table below).
   * - 0x3000 + 0x10 ch
     - ``CHAN_EXPECT_LO``
     - RO
     - 0
     - E bits 31:0.
   * - 0x3004 + 0x10 ch
     - ``CHAN_EXPECT_HI``
     - RO
     - 0
     - E bits 63:32.
   * - 0x3008 + 0x10 ch
     - ``CHAN_STATE``
     - RO
     - 0
     - 0 state valid, 1 resetting, 2 pending winner, 5:3 packets of the channel in the lanes.

.. list-table:: Registers of the hold, gap, FEC and request units
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0030
     - ``SKEW_WINDOW``
     - RW
     - 0x00000100
     - 15:0 cycles a range waits before it is declared, so a slower line can fill it.
   * - 0x0034
     - ``FEC_WAIT``
     - RW
     - 0x00004E20
     - 23:0 cycles a declared range on a FEC-enabled channel waits for FEC before a request.
   * - 0x0038
     - ``GAP_TIMEOUT``
     - RW
     - 0x00030000
     - 23:0 cycles after declaration when a range is released with the gap flag.
   * - 0x003C
     - ``RETRY_LIMIT``
     - RW
     - 0x00000003
     - 3:0 requests per range before it is released.
   * - 0x0040
     - ``REQ_RETRY``
     - RW
     - 0x00004000
     - 23:0 cycles between retries of one range.
   * - 0x0044
     - ``REQ_RATE``
     - RW
     - 0x00000040
     - 15:0 minimum cycles between two request frames.
   * - 0x0048
     - ``FEC_B``
     - RW
     - 0
     - 7:0 first consecutive root b of the generator polynomial.
   * - 0x004C
     - ``FEC_SETTLE``
     - RW
     - 0x00000400
     - 15:0 cycles after R moves to a later block before the earlier block is closed.
   * - 0x0050
     - ``BLOCK_TIMEOUT``
     - RW
     - 0x00010000
     - 23:0 cycles after a block's first position when it is closed.
   * - 0x0054
     - ``STALE_TIMEOUT``
     - RW
     - 0
     - Cycles without a header of the channel on any line (heartbeats included) before the channel is stale. 0 disables, and every bit then reads 0. A channel with no header since the last hardware reset is not stale. A bit rises no earlier than ``STALE_TIMEOUT`` cycles and no later than ``STALE_TIMEOUT`` + 66 cycles after the channel's last header or the last ``STALE_TIMEOUT`` write, whichever is later. A write of ``STALE_TIMEOUT`` clears every bit and restarts the window of every watched channel. A timeout above 0xFFFFFF00 may be missed. The next header of the channel clears the bit.
   * - 0x0058, 0x005C
     - ``CHAN_STALE_LO``, ``CHAN_STALE_HI``
     - RO
     - 0
     - One bit per channel, set while the channel is stale.
   * - 0x0060
     - ``HOLD_TIMEOUT``
     - RW
     - 0x00030000
     - 23:0 cycles after a range becomes real when it is released, whatever its state.
   * - 0x0064
     - ``HOLD_FREE``
     - RO
     - 0x00002000
     - 13:0 free 256-bit words of the hold store.
   * - 0x0068, 0x006C
     - ``REQ_SRC_MAC_LO``, ``REQ_SRC_MAC_HI``
     - RW
     - 0
     - Source MAC address of requests, bits 31:0 and 47:32.
   * - 0x0070, 0x0074
     - ``REQ_DST_MAC_LO``, ``REQ_DST_MAC_HI``
     - RW
     - 0
     - Destination MAC address of requests.
   * - 0x0078
     - ``REQ_SRC_ADDR``
     - RW
     - 0
     - Source IPv4 address of requests.
   * - 0x007C
     - ``REQ_SRC_PORT``
     - RW
     - 0
     - 15:0 source UDP port of requests.
   * - 0x0080 + 8 p
     - ``REQ_SERVER_ADDR``
     - RW
     - 0
     - Recovery server IPv4 address of profile p.
   * - 0x0084 + 8 p
     - ``REQ_SERVER_PORT``
     - RW
     - 0
     - 15:0 recovery server UDP port of profile p.
   * - 0x2180 + 4 i
     - FEC, hold, gap and request counters
     - RO
     - 0
     - ``SLOT_SHORTAGE``, ``BLOCKS_COMPLETE``, ``BLOCKS_FAST``, ``BLOCKS_SLOW``, ``DECODE_FAIL``, ``CRC_FAIL``, ``REBUILT``, ``HOLD_OVERFLOW``, ``RANGES_RELEASED``, ``REQUESTS``, ``RETRIES``, ``REPLIES``, ``REPLIES_LATE``, ``REPLIES_UNMATCHED`` for i from 0 to 13 (see `FEC, hold, gap and request counters`_).

.. list-table:: FEC, hold, gap and request counters
   :header-rows: 1

   * - i
     - Name
     - Counts
   * - 0
     - ``SLOT_SHORTAGE``
     - Blocks that found no free slot and are unprotected.
   * - 1
     - ``BLOCKS_COMPLETE``
     - Blocks whose data positions all arrived, so no rebuild was needed.
   * - 2
     - ``BLOCKS_FAST``
     - Blocks rebuilt on the fast path.
   * - 3
     - ``BLOCKS_SLOW``
     - Blocks decoded on the slow path.
   * - 4
     - ``DECODE_FAIL``
     - Blocks that could not be decoded (too many positions lost), and slow-path blocks
       with at least one failed column.
   * - 5
     - ``CRC_FAIL``
     - Rebuilt packets that are not released, because their length or CRC-32 check
       failed, because a failed slow-path column lies below their length or in their
       trailer, or because they are suspects that the slow path decoded with n - k - e = 0.
   * - 6
     - ``REBUILT``
     - Rebuilt packets offered to arbitration.
   * - 7
     - ``HOLD_OVERFLOW``
     - Packets lost because the hold store had no free handle or page. ``HOLD_DROP``
       counts them too, with every other packet that could not be held.
   * - 8
     - ``RANGES_RELEASED``
     - Ranges released with the gap flag, the old session's ranges at a switch included.
   * - 9
     - ``REQUESTS``
     - Request frames, retries included.
   * - 10
     - ``RETRIES``
     - Request frames that repeat an earlier request of the same range.
   * - 11
     - ``REPLIES``
     - Replies accepted: recovery-line data packets matched to an outstanding request and
       not found to be duplicates.
   * - 12
     - ``REPLIES_LATE``
     - Replies found to be duplicates. They do not count in ``REPLIES``.
   * - 13
     - ``REPLIES_UNMATCHED``
     - Recovery-line data packets discarded because no request of their channel was
       outstanding.

A shadow counts ``DUPLICATE`` once, in the cycle in which the later of its winner's good
check and its own good check is applied. A shadow whose winner or own check fails is not
counted. A held packet found to be a
duplicate when hold offers it counts ``DUPLICATE``. A held packet freed by its own bad check counts
nothing beyond ``FCS_BAD``.

Counters are 32 bits and wrap. A counter event in the same cycle as ``COUNTER_CLEAR``
is lost.

.. list-table:: Receiver counters
   :header-rows: 1

   * - i
     - Name
     - Counts
   * - 0
     - ``FRAMES``
     - Frames seen.
   * - 1
     - ``FCS_BAD``
     - Frames with a bad frame check.
   * - 2
     - ``NOT_UDP``
     - Not IPv4 or not UDP.
   * - 3
     - ``IP_CSUM``
     - Bad IPv4 header checksum.
   * - 4
     - ``FRAGMENT``
     - IPv4 fragments.
   * - 5
     - ``NO_CHANNEL``
     - No table entry matched.
   * - 6
     - ``MALFORMED``
     - Inconsistent lengths, payload too short for the profile.
   * - 7
     - ``FEC_HDR``
     - Bad radio FEC header (R only).
   * - 8
     - ``PARITY``
     - Radio parity packets (R only).
   * - 9
     - ``ACCEPTED``
     - Packets passed to arbitration.
   * - 10
     - ``FEC_MISMATCH``
     - Radio data packets whose FEC header disagrees with the venue header.
   * - 11
     - ``TRUNCATED``
     - Frames that ended inside the UDP payload.
   * - 12
     - ``OVERSIZE``
     - Frames over the line's maximum.
   * - 13
     - ``DISABLED``
     - Frames discarded while ``CTRL.ENABLE`` is 0.

.. list-table:: Block counters
   :header-rows: 1

   * - i
     - Name
     - Counts
   * - 0
     - ``DIRECT``
     - Packets delivered direct.
   * - 1
     - ``DUPLICATE``
     - Duplicate packets dropped.
   * - 2
     - ``OLD_SESSION``
     - Previous-session packets dropped.
   * - 3
     - ``SESSION``
     - Session switches: a packet of a new session held while the channel waits for the
       switch, including waits dropped later because every new-session packet failed. The
       first packet after a reset is not a switch.
   * - 4
     - ``CANCEL``
     - Cancel records sent.
   * - 5
     - ``GAP``
     - Messages sent with the gap flag.
   * - 6
     - ``HOLD_DROP``
     - Packets dropped because they could not be held. This includes a packet that its
       channel cannot park (see `Ordering and delivery`_, Ranges), and every packet of a
       line that arrives while five direct packets of that line wait in hold for their
       lane's admission report, four of them reported late. Such a drop opens a range
       like any other loss.
   * - 7
     - ``MSG_OVERFLOW``
     - Packets cut because a message did not fit its lane buffer, or because 12 input beats waited behind a message start (messages under 4 bytes at line rate).
   * - 8
     - ``MSG_MALFORMED``
     - Packets cut at a malformed message length.
   * - 9
     - ``HEARTBEAT``
     - Heartbeats, whatever their outcome. No arbitration counter counts while a datapath reset is pending.
   * - 10
     - ``EOS``
     - End-of-session packets.
   * - 11
     - ``CHAN_RESET_DROP``
     - Data, heartbeat and end-of-session packets dropped during a channel reset.
   * - 12
     - ``MESSAGES``
     - Messages delivered.

Meeting points
--------------

These are the places where two requests can meet on one resource, with the outcome.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``CTRL.SW_RESET`` written while a delivered packet's frame check is open
     - The clear waits for the check. A bad check sends its cancel record first.
   * - A ``STALE_TIMEOUT`` write and the expiry of a channel's stale timeout in the same cycle
     - The write wins. The bit stays 0 and the channel's window restarts.
   * - Headers of two lines for one channel complete in the same cycle
     - Decided in line order A, B, R, recovery. The first one that is in order is direct. The others see its E.
   * - A bad frame check and the next header of the same channel in the same cycle
     - The check is applied first, so the header sees E = d.
   * - A good copy of a cancelled range arrives on another line while the cancel record waits in its lane
     - The new copy is held while the cancelled packet is still in its lane, so the cancel record always precedes the redelivery. When the cancelled packet was the channel's first packet after a reset, the held copy is then delivered as the first packet, with the session flag. A copy on the same line follows the cancel record in that lane.
   * - APB write to a channel table entry while a frame of that entry is being looked up
     - A frame whose lookup stage is after the write's access phase sees the new entry. A frame already looked up keeps its channel.
   * - APB write to a profile or ``CHAN_CFG`` while the channel has traffic
     - Each field of a packet in flight may see the old or the new value, and the order is free. Software changes a channel's profile only while the channel is disabled in every table or right after a channel reset.
   * - ``CHAN_RESET`` written while a channel reset is busy
     - Ignored, with ``pslverr``.
   * - ``CTRL.SW_RESET`` written while a channel reset is busy
     - The datapath reset also ends the channel reset, and both done bits are set.
   * - Channel reset while a packet of the channel is delivered and its check is open
     - The packet completes. A bad check still sends its cancel record before the channel clears.
   * - ``COUNTER_CLEAR`` and a counter event in the same cycle
     - The counter reads 0 afterwards.
   * - ``IRQ_STATUS`` write-one-to-clear and a new event of the same bit in the same cycle
     - The bit stays set.
   * - A range release and a good copy that fills the range, decided within a few cycles of each other
     - Either outcome is correct. The copy is delivered and the range closes, or the range is released with the gap flag and the copy is a duplicate.
   * - A header of a channel and the expiry of its stale timeout in the same cycle
     - The header wins and the bit stays 0.
   * - A write to a ``REQ_*`` register while a request frame is built
     - The frame keeps the values of the cycle its build started.
   * - ``TIME_HI`` write and the counter increment in the same cycle
     - The loaded value wins. The next cycle adds ``TIME_INC``.
