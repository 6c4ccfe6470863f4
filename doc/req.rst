Request unit (hfh_req)
======================

``hfh_req`` turns the requests of the gap unit into retransmission request frames on
``m_req``, one frame at a time, and keeps a table of outstanding requests that the
arbiter uses to accept or drop replies on the recovery line. It takes a request from
``gap_req`` only when it can start building the frame, so the queue of waiting requests
is the set of pending slots inside ``hfh_gap``, served round robin over the 256 range
slots. No request is lost under output backpressure, because a pending slot stays
pending until ``hfh_req`` takes it.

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

Settings are copied when the build starts, so a register write never changes a frame
that is waiting or being sent.

Timing
------

A request taken in cycle h has its server and session read in cycles h+1 and h+2. The
IPv4 checksum is a three-stage adder tree (address halves, their sum with the fixed
fields, carry fold) followed by the final fold and inversion, so the frame is built in
cycle h+5 and its first beat is offered in cycle h+7. ``hfh_gap`` offers a request 3
cycles after the cycle it decides to request, so the first beat leaves 10 cycles and the
last beat 17 cycles after that decision when no other request waits and the output is
ready. The specification asks for 32. The figure is the worst case over the requests of
``req_retries`` (``make test``), from the decision to the last beat, and every test
without output backpressure fails a request that is taken at once and takes more than
32.

``REQ_RATE`` is the least number of cycles between the first beats of two frames. A
request is taken only when the rate limit lets its frame start 7 cycles later, so the
retry timer of ``hfh_gap``, which starts at the transfer, starts with the frame. No new
request is taken while a frame is built, waits or is sent, so frames start at least 15
cycles apart whatever ``REQ_RATE`` is. A 62-byte frame with its preamble and gap takes
about 24 cycles on a 10 Gb/s MAC, so this never limits the port.

A retry also waits until ``REQ_RETRY`` has passed since the first beat of the previous
frame of its range. A 256-entry RAM keeps the first-beat cycle of each range slot for
this. It matters only when ``m_req_tready`` held back that previous first beat, because
the gap unit times retries from the transfer.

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
       counter events, latency from declaration to last beat.
   * - ``req_replies``
     - Reply accepted, range closed, lingering entry, late reply counted and closing
       the entry, no further request, an unanswered entry expiring, a sequence wrap in
       the requested range.
   * - ``req_policy``
     - FEC wait, FEC failure, gap timeout, retry limit 0.
   * - ``req_force``
     - Forced release of the oldest of three ranges, then of the next.
   * - ``req_rate``
     - Six ranges at once with ``m_req_tready`` high and ``REQ_RATE`` from 9 to 41 in
       steps of 8: frames exactly ``REQ_RATE`` apart (15 for 9), each first beat 7 cycles
       after its request was taken.
   * - ``req_load``
     - All 256 slots at once with random output backpressure and a retry time shorter
       than one round of requests: every range requested twice with the retry spacing
       kept, then released, the rate checked by the bound checker.
   * - ``req_reset``
     - Datapath reset in a frame held by backpressure, no frame in quiesce, clear, a
       request after the clear, channel reset withdrawing the entry, hardware reset in a
       frame with a range opened in the first cycle after it.

All seven pass (``make test`` with the req tests, seed 1). Frame headers are not yet read
by tshark at this level. The top-level tests do that.
