Request unit (hfh_req)
======================

``hfh_req`` turns the requests of the gap unit into retransmission request frames on
``m_req`` and keeps a table of outstanding requests that the arbiter uses to accept or
drop replies on the recovery line. It holds one taken request besides the frame on the
port, and takes the next request while the last two beats of a frame leave, so frames
follow back to back. It takes a request from ``gap_req`` only when the frame can start
two cycles later, so the queue of waiting requests is the set of pending slots inside
``hfh_gap``, served round robin over the 256 range slots. No request is lost under
output backpressure, because a pending slot stays pending until ``hfh_req`` takes it.

Retry timing belongs to ``hfh_gap`` (see the gap unit note). ``hfh_req`` sends each
request it takes exactly once and never retries on its own.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk`` ``rst_n`` ``clear``
     - in
     - 1, 1, 1
     - Clock, asynchronous reset (active low), datapath clear.
   * - ``quiesce``
     - in
     - 1
     - ``csr_quiesce``. No request is taken and no frame starts while it is high.
   * - ``gap_req_valid`` ``gap_req_ready`` ``gap_req_channel`` ``gap_req_slot`` ``gap_req_first`` ``gap_req_count`` ``gap_req_retry``
     - in, out, in
     - 1, 1, 6, 2, 64, 16, 1
     - Requests of hfh_gap. ``gap_req_ready`` does not depend on ``gap_req_valid``.
   * - ``rng_valid`` ``rng_kind`` ``rng_channel`` ``rng_slot``
     - in
     - 1, 2, 6, 2
     - Range events of hfh_hold. Only ``HFH_RNG_CLOSE`` is used.
   * - ``chan_rst_valid`` ``chan_rst_channel``
     - in
     - 1, 6
     - ``csr_chan_rst_valid`` and ``csr_chan_rst_channel``: a channel reset starts.
   * - ``chan_clear_valid`` ``chan_clear_channel``
     - in
     - 1, 6
     - ``arb_chan_clear_valid`` and ``arb_chan_clear_channel``: a channel reset ends.
   * - ``sess_rd_channel`` / ``sess_rd_session``
     - out / in
     - 6 / 80
     - Current session of a channel from the arbiter, one cycle after the channel.
   * - ``rec_hdr_valid`` ``rec_hdr_kind`` ``rec_hdr_channel``
     - in
     - 1, 3, 6
     - Header records of the recovery line (``rx_hdr_*`` of line 3).
   * - ``rec_dec_valid`` ``rec_dec_action``
     - in
     - 1, 2
     - Arbiter decisions of lane 3 (``arb_dec_valid[3]``, ``arb_dec_action`` of lane 3).
   * - ``req_chan_open``
     - out
     - 64
     - The channel has an outstanding or lingering request (see `Outstanding requests`_).
   * - ``m_req_tdata`` ``m_req_tkeep`` ``m_req_tlast`` ``m_req_tvalid`` / ``m_req_tready``
     - out / in
     - 64, 8, 1, 1 / 1
     - Request frames to the MAC transmitter.
   * - ``req_idle``
     - out
     - 1
     - No frame is on the port. The datapath reset waits for it.
   * - ``req_event``
     - out
     - 14 x 3
     - ``REQUESTS``, ``RETRIES``, ``REPLIES`` and ``REPLIES_LATE`` in the ``fx_event``
       format.
   * - ``csr_chan_prof``
     - in
     - 64 x 3
     - Profile of each channel, which selects the recovery server.
   * - ``csr_req_src_mac`` ``csr_req_dst_mac`` ``csr_req_src_addr`` ``csr_req_src_port``
     - in
     - 48, 48, 32, 16
     - Source and destination of every request.
   * - ``csr_req_server_addr`` ``csr_req_server_port``
     - in
     - 8 x 32, 8 x 16
     - Recovery server of each profile.
   * - ``csr_req_rate`` ``csr_req_retry``
     - in
     - 16, 24
     - ``REQ_RATE``, and ``REQ_RETRY`` for the linger time of a closed request and the
       least spacing of a retry.

Request frame
-------------

Every request is a 62-byte frame of eight beats, the last beat with ``TKEEP`` 0x3F. Byte 0
of a beat is bits 7:0 and is first on the wire, and every multi-byte field is in network
order, so MAC bits 47:40, IPv4 address bits 31:24 and port bits 15:8 are sent first.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0 to 5
     - destination MAC
     - ``REQ_DST_MAC``
   * - 6 to 11
     - source MAC
     - ``REQ_SRC_MAC``
   * - 12 to 13
     - EtherType
     - 0x0800
   * - 14 to 33
     - IPv4 header
     - version 4, IHL 5, TOS 0, total length 48, identification 0, DF set, TTL 64,
       protocol 17, header checksum, source ``REQ_SRC_ADDR``, destination
       ``REQ_SERVER_ADDR`` of the channel's profile
   * - 34 to 41
     - UDP header
     - source port ``REQ_SRC_PORT``, destination port ``REQ_SERVER_PORT`` of the profile,
       length 28, checksum 0
   * - 42 to 51
     - session
     - The channel's current session from the arbiter, unused bytes zero.
   * - 52 to 59
     - first sequence
     - ``gap_req_first``, big endian.
   * - 60 to 61
     - count
     - ``gap_req_count``, big endian.

Settings, the server of the channel's profile included, are copied at the transfer, so
a register write never changes a frame that is waiting or being sent.

Timing
------

The beat on ``m_req`` is a register, loaded when the frame starts and at every beat
transfer. A request taken in cycle h has its fields and settings in place in cycle h+1,
and its session is read from the arbiter in cycle h+2. The IPv4 checksum is a
three-stage adder tree (address halves, their sum with the fixed fields, carry fold)
followed by the final fold and inversion, and is ready in cycle h+4, when beat 3 is
loaded at the earliest. The frame of a first request therefore starts in cycle h+1 and
its first beat is offered in cycle h+2. A retry waits one more cycle for its spacing
check, so its first beat is offered in cycle h+3.

``hfh_gap`` offers a request 2 cycles after the cycle it decides to request, so with the
output ready the first beat of a request that does not wait leaves 4 cycles after that
decision and its last beat 11 cycles after it. A request decided while others wait
leaves when the frames ahead of it have left, 8 cycles per frame. The specification
asks for the first beat within 32 cycles of the decision. A burst of n requests decided
in consecutive cycles (neighbouring range slots) leaves its last first beat
4 + 7 (n - 1) cycles after its decision, so up to five such requests meet the target and
a sixth does not. Requests of different channels on the same slot are decided 4 cycles
apart, and up to eight of them meet it. These bounds follow from the frame length and
were not all run.

.. list-table::
   :header-rows: 1

   * - Measure (``make req-latency``, test ``req_latency``)
     - Result
     - Target
   * - Decision to first beat, every first request
     - 25 cycles
     - 32
   * - Decision to last beat, every first request
     - 32 cycles
     - none

``req_latency`` runs twelve rounds with ``REQ_RATE`` 0 and the output ready. Each round
makes the ranges of several channels real in consecutive event cycles, at a different
point of the scan: six channels on slot 0, four ranges on neighbouring slots of two
channels, or four channels on random slots. The worst case is a request that waits
behind three others of neighbouring slots.

``REQ_RATE`` is the least number of cycles between the first beats of two frames. A
request is taken only when the rate limit lets its frame start 2 cycles later, so the
retry timer of ``hfh_gap``, which starts at the transfer, starts with the frame. Frames
start exactly ``REQ_RATE`` cycles apart when requests wait, and 8 cycles apart when
``REQ_RATE`` is 8 or less. A 62-byte frame with its preamble and gap takes about 24
cycles on a 10 Gb/s MAC, so a MAC without a frame buffer paces the frames with
``m_req_tready``.

A retry also waits until ``REQ_RETRY`` has passed since the first beat of the previous
frame of its range. A 256-entry RAM keeps the first-beat cycle of each range slot for
this. It matters only when ``m_req_tready`` held back that previous first beat, because
the gap unit times retries from the transfer.

Because the next request is taken during beat 6 of a frame, its fields replace those of
the frame on the port while beat 7 is still to come. Beat 7 (the low half of the first
sequence and the count) is therefore taken from a copy made when the frame starts.

Outstanding requests
--------------------

The table has one entry per range slot, so a range has at most one outstanding
request. An entry opens when its request is taken from ``gap_req``, a retry included.
When the range closes (``HFH_RNG_CLOSE`` of the slot) the entry lingers for one to two
``REQ_RETRY`` periods, so that a reply that arrives after FEC or a late line copy filled
the range still finds it. ``req_chan_open`` is high for a channel with any open or
lingering entry, one cycle after the entry changes.

Replies are matched by channel. A small FIFO pairs each recovery-line header with the
arbiter's decision for it, which comes in header order.

.. list-table::
   :header-rows: 1

   * - Recovery-line data packet
     - Counted
     - Table
   * - Decided ``DIRECT``, ``HOLD`` or ``SHADOW`` while the channel has an entry
     - ``REPLIES``
     - Unchanged. The range closes through the hold unit when the reply fills it.
   * - Decided ``DIRECT``, ``HOLD`` or ``SHADOW`` with no entry (``CTRL.REC_UNSOLICITED`` set)
     - Nothing
     - Unchanged.
   * - Decided ``DISCARD`` while the channel has an entry
     - ``REPLIES_LATE``
     - The channel's lingering entries close.
   * - Discarded with no entry (``req_chan_open`` low)
     - ``REPLIES_UNMATCHED``, raised by the arbiter
     - Unchanged.

Heartbeat and end-of-session packets on the recovery line are not replies. A request
stays outstanding while its range is open, so every packet of a reply that comes in
several packets is accepted, and a reply that only partly fills its range leaves the
request outstanding for the retry that asks for the rest.

Resets
------

* A datapath reset raises ``quiesce``. A frame on the port is finished, a frame that is
  built but not started waits, and no request is taken. ``req_idle`` is high outside a
  frame, so ``hfh_csr`` starts the clear after the last beat, and the clear drops the
  waiting frame, the table and the pairing FIFO in one cycle.
* A channel reset withdraws the channel's entries when it starts and again when it ends,
  so a request taken in between is withdrawn too. A frame of the channel already taken
  is still sent.
* ``REQUESTS`` counts every frame and ``RETRIES`` the frames whose request had
  ``gap_req_retry`` set, both at the first beat.

Verification
------------

``hfh_req_chk`` is bound to every instance. It applies the AXI4-Stream rules to
``m_req`` (valid held until ready, payload stable, contiguous ``TKEEP``), asserts the frame
shape (``TKEEP`` 0xFF before the last beat, 0x3F on it, ``TLAST`` on the eighth beat), the
rate, that no frame starts while ``quiesce`` is high, that ``req_idle`` is low exactly while
a frame is on the port, that the port is quiet in the clear, and that the pairing FIFO
never overflows or underflows.

``dv/unit/req`` is a designer smoke test, not the unit's verification. It runs
``hfh_gap`` and ``hfh_req`` together against a stand-in hold unit and checks every frame
byte by byte against its request, with the IPv4 checksum summed independently.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``req_retries``
     - One range: request, two retries at least ``REQ_RETRY`` apart, release for retries,
       counter events.
   * - ``req_replies``
     - Reply accepted, range closed, lingering entry, late reply counted and closing
       the entry, no further request, an unanswered entry expiring, a sequence wrap in
       the requested range.
   * - ``req_policy``
     - FEC wait, FEC failure, gap timeout, retry limit 0.
   * - ``req_force``
     - Forced release of the oldest of three ranges, then of the next. A force two
       cycles after a ``HFH_RNG_REAL`` and after a close of its channel, and one in the
       cycle of a ``HFH_RNG_REAL``.
   * - ``req_rate``
     - Six ranges declared in one scan pass with ``m_req_tready`` high and ``REQ_RATE``
       from 1 to 41 in steps of 8: frames exactly ``REQ_RATE`` apart (8 for 1), each
       first beat 2 cycles after its request was taken.
   * - ``req_load``
     - All 256 slots at once with random output backpressure and a retry time shorter
       than one round of requests: every range requested twice with the retry spacing
       kept, then released, the rate checked by the bound checker.
   * - ``req_reset``
     - Datapath reset in a frame held by backpressure, no frame in quiesce, clear, a
       request after the clear, channel reset withdrawing the entry, hardware reset in a
       frame with a range opened in the first cycle after it.
   * - ``req_latency``
     - Bursts of requests of several channels with ``REQ_RATE`` 0 and the output ready
       (see `Timing`_). Every test without output backpressure and with ``REQ_RATE`` of
       8 or less also fails a first request whose first beat leaves more than 32 cycles
       after its decision.

All eight pass (``make test`` with the req tests, seed 1). Frame headers are not yet read
by tshark at this level. The top-level tests do that.
