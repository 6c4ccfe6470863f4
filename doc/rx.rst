Receiver (hfh_rx)
=================

One ``hfh_rx`` sits on each input line. It registers the MAC stream, parses Ethernet,
IPv4 and UDP, looks up the channel in the line's table, takes the venue fields at the
channel's profile offsets and passes the raw payload beats on. On the radio line
(``RADIO = 1``) it also checks the FEC header. It never stalls its input, and every
output leaves a fixed number of cycles after the input beat that caused it.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``hfh_rx``
     - Input register, frame tracking, pass and decision logic, tags, counter events,
       output registers.
   * - ``hfh_rx_parse``
     - Header byte capture, registered header geometry, IPv4 checksum, early checks,
       lookup key, payload window.
   * - ``hfh_rx_lookup``
     - 64-entry compare and lowest-entry OR-encoder in one stage, registered result.
   * - ``hfh_rx_fields``
     - Combinational session, sequence and count extraction for one profile from a
       venue-aligned byte window. The rebuild unit reuses it.
   * - ``hfh_rx_fec``
     - FEC header decode, range checks and the CRC-16 over bytes 0 to 13
       (``hfh_crc16_ccitt_8`` chained 14 times).

The payload window holds UDP payload bytes 0 to 63 (0 to 79 on R) aligned to byte 0.
Because the UDP payload always starts at byte lane 2 or 6 (Ethernet header 14 or 18
bytes, IPv4 header a multiple of 4), the window is written through a 2-way lane select.

Pipeline and latency
--------------------

Every beat goes through three registers:

#. Stage 1 holds the input beat as received. Header bytes are captured at lanes that
   depend only on the tag and IHL, the checksum accumulates, the lookup compares
   destination address and port in the port beat and encodes the lowest matching entry,
   and the payload window is written.
#. Stage 2 holds the beat one cycle later. The registered channel and profile of the
   lookup are used, the early checks are decided, the pass and decision are made and the
   header kind is formed.
#. The output registers drive the receiver outputs.

.. list-table::
   :header-rows: 1

   * - Output
     - Leaves after the input handshake of
     - Cycles
   * - Beat
     - the same beat
     - 3
   * - Header record
     - the decision beat
     - 3 (``HFH_RX_HDR_LAT``)
   * - Frame check
     - the frame's last beat
     - 3
   * - Counter events
     - the frame's last beat
     - 3

The lookup isolates the lowest matching entry with a log-depth prefix OR over the 64
match bits and forms the channel number and the profile with OR trees, so there is no
priority chain. Its channel, profile and found flag are registered at the port beat and
copied once more, one cycle later, into the result that stays valid for the rest of the
frame.

The registered lookup result is ready three cycles after the port beat (the beat with
the UDP destination port). A venue header can end before that, so the fields come
from one of three paths, chosen by how early the profile is known:

* Profile known in stage 1 of the decision beat: the 64-byte extractor reads the window
  as it is being written and registers the fields, and stage 2 compares them. This
  covers R and every header that ends two or more cycles after the port beat.
* Header ending one cycle after the port beat (A, B and recovery, first-message
  offset up to 10): a 10-byte extractor reads venue bytes 0 to 9 in stage 2 with the
  registered profile.
* Header ending in the port beat (payload at lane 6, first-message offset up to 2):
  the fields and kind of all eight profiles are formed from venue bytes 0 and 1, and the
  profile registered at the port beat selects one.

Every extractor takes a sequence width field outside 1 to 8 as 8, as the arbiter's
serial arithmetic does, so such a profile reads the eight bytes at the field's offset.

The decision position of every profile is registered from the header geometry, so a
decision needs only a select and a compare once the channel is known.

Decisions
---------

The decision beat is the beat that holds venue payload byte (first-message offset - 1),
which is the last UDP header byte (FEC header byte on R) when the offset is 0. A frame
that ends before that byte is decided at its last beat. On R, a bad FEC header and a
parity packet are decided at the beat holding FEC header byte 15.

A frame is passed if every early check below succeeds and the frame reaches the beat
holding venue payload byte 0. That beat carries ``rx_beat_first``, and every beat up
to ``tlast`` follows it. The checks, in order, each decided at the beat that holds its
last byte:

#. EtherType after an optional 802.1Q tag is 0x0800 (``NOT_UDP``).
#. IPv4 version 4 and IHL at least 5 (``NOT_UDP``).
#. Header checksum (``IP_CSUM``), MF or fragment offset (``FRAGMENT``), protocol 17
   (``NOT_UDP``), and the IPv4 total length plus the Ethernet header (14 or 18 bytes) at
   most 1,518 bytes, or 1,536 on R (``OVERSIZE``).
#. UDP length from 8 to the IPv4 total length minus the header (``MALFORMED``), channel
   found (``NO_CHANNEL``), and on R a UDP payload of at least 16 bytes (``FEC_HDR``).

A frame that ends before a check can be decided, or before the venue beat, is dropped
as ``TRUNCATED``. A passed packet's header kind is set at the decision, first match wins:

.. list-table::
   :header-rows: 1

   * - Condition
     - Kind
     - Event
   * - R, FEC header bad
     - drop
     - ``FEC_HDR``
   * - R, FEC header good, parity
     - parity
     - ``PARITY``
   * - R, frame ends inside the FEC header
     - drop
     - none
   * - UDP payload shorter than the first-message offset
     - drop
     - ``MALFORMED``
   * - Frame ends before the decision byte
     - drop
     - none
   * - R, FEC sequence or count differs from the venue's
     - drop
     - ``FEC_MISMATCH``
   * - ``EOS_EN`` and count equals ``EOS_VAL``
     - end of session
     - ``ACCEPTED``
   * - Count 0
     - heartbeat
     - ``ACCEPTED``
   * - Otherwise
     - data
     - ``ACCEPTED``

A drop record carries zero session, sequence and count. A parity record carries the FEC
header's sequence and count and a zero session. ``rx_hdr_fec`` is zero on A, B and
recovery and when the frame ended inside the FEC header. Bit 6 of FEC byte 0 is not
checked. ``rx_hdr_plen`` is the low 11 bits of the UDP length minus 8 (minus 24 on R).
The tag counts header records from 0 after reset or clear and wraps at 16.

The frame check is bad when the MAC verdict is bad, the frame ends before the UDP
length is complete, or the frame exceeds 1,518 bytes (1,536 on R).

Counter events
--------------

Every frame raises its events in one cycle, with its last beat, so no event bit can be
raised twice in a cycle.

.. list-table::
   :header-rows: 1

   * - Event
     - Raised for
   * - ``FRAME``
     - Every frame, including disabled ones.
   * - ``FCS_BAD``
     - Every frame with ``tuser`` set on its last beat, including disabled ones.
   * - ``DISABLED``
     - A frame whose first beat arrived with ``enable`` low. No other event but
       ``FRAME`` and ``FCS_BAD``.
   * - ``NOT_UDP``, ``IP_CSUM``, ``FRAGMENT``, ``NO_CHANNEL``
     - The first failing early check.
   * - ``MALFORMED``
     - A bad UDP length, or a passed packet whose payload is shorter than the
       first-message offset.
   * - ``FEC_HDR``
     - A radio frame with a UDP payload under 16 bytes, or a passed packet with a bad FEC
       header.
   * - ``PARITY``, ``FEC_MISMATCH``, ``ACCEPTED``
     - Passed packets by header kind, as above.
   * - ``TRUNCATED``
     - A frame dropped as truncated, or a passed packet whose frame ends before its UDP
       length is complete.
   * - ``OVERSIZE``
     - A frame dropped by its IPv4 total length, and every frame that is not disabled and
       exceeds the line's maximum, whatever its fate.

Resets and enable
-----------------

``s_tready`` is low during ``rst_n``, for one cycle after it, and while ``clear`` is
high. It comes from a flop that is reset low and set at the first clock edge after
``rst_n`` rises, so the reset net never reaches the handshake or the beat enables. A
reset that is already low at power-up has no falling edge, so that flop, like every
other, is cleared only by the first clock edge. ``hfh_top`` gates the line ready with
the reset for that first cycle, and ``hfh_rx_chk`` checks the ready from that edge on.

``clear`` returns all control state to reset in one cycle but keeps the frame tracker,
which follows the MAC's framing. After a clear that cut a frame, the rest of that frame
is discarded up to its ``tlast`` and raises no event. Outputs already in the pipeline
when ``clear`` rises are cancelled. ``rst_n`` clears the frame tracker as
well, so the receiver takes the first beat after a hardware reset as a frame start.
This is correct only when the MAC is reset with the block.

During a datapath reset ``quiesce`` is high from the ``SW_RESET`` write until the clear
ends. ``rx_settled`` rises once the frame that was in progress at the write has ended and
its frame check has left the output registers, four cycles after the handshake of its last
beat, or four cycles after ``quiesce`` rises when the line was between frames. It stays high until ``quiesce``
falls. Frames that start after the write are parsed as usual, but the arbiter takes none
of their headers, and the clear may cut them.

``enable`` is sampled with the first beat of a frame. A frame that starts while it is
low is discarded whole, and a frame that starts while it is high is parsed to its end.

Verification
------------

We verify the unit with its own testbench (``dv/unit/rx``), which plays frames built
with scapy through a line instance and a radio instance, on fixed seeds. The expected headers, frame checks,
beats and counter totals come from a Python model written from the interface
specification and the rules above. Beats are sent back to back, at 10 Gb/s pacing and
with random gaps, and the testbench checks the cycle of every beat, header and frame
check against its input handshake. ``hfh_rx_chk`` is bound to both instances.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``rx_frames``
     - All eight profiles, with and without VLAN, IHL 5 to 15, heartbeat, end of
       session, duplicate table keys, channel 63, minimum and 1,514-byte frames.
   * - ``rx_errors``
     - Bad checksum, fragments, other protocols, other EtherTypes, bad version and IHL,
       UDP length errors, no channel, short payloads, truncation at ten points,
       bad frame checks, oversize, runts and random corruption.
   * - ``rx_radio``
     - Data and parity, 1,536-byte and 1,537-byte frames, every CRC bit, range and type
       errors, sequence and count mismatch, short UDP payloads, truncation in the FEC
       header, a tagged radio frame with IP options.
   * - ``rx_reset``
     - Clear and reset after beats 0 to 12 and in the last beat, back to back and paced,
       then the next frames; frames while disabled.
   * - ``rx_random``, ``rx_random_r``
     - 600 frames each on eight random profiles with random channel profiles, with bit
       flips, cuts, appended bytes and bad frame checks (on R also parity and sequence
       mismatches).
   * - ``rx_oversize``, ``rx_oversize_r``
     - Frames of exactly the largest size and one byte more, with and without VLAN, back to
       back and paced. Short frames whose IPv4 total length is at the limit, one over and
       0xFFFF. An oversize total length together with a bad checksum, a fragment, another
       protocol, a bad UDP length, no channel, a bad frame check, IP options and a cut
       before the IP header ends. On R also the 1,536-byte parity frame and one byte more.
   * - ``rx_seq_width``, ``rx_seq_width_r``
     - Sequence width fields 0, 9, 12 and 15 in both byte orders, on the MoldUDP64 layout
       and on a 10-byte header with the sequence at offset 2, which A takes from the
       10-byte extractor when the frame is tagged. The expected sequence is the eight bytes
       at the field's offset.

Mutants
~~~~~~~

The receiver rows of the mutant table run with ``scripts/mutants.py run --units rx``.
Three rows survived their first run against ``rx_random`` and were handled as follows:

* M07 (``valid_s2`` set instead of cleared by ``clear``) is caught by ``rx_reset``. A
  clear after the last beat leaves a stale last beat in stage 2, and the mutant raises
  a second ``FRAME`` event for it. The row now names ``rx_reset``.
* M05 (``fec_k`` all ones) and M06 (``fec_count`` all ones) change constants in the
  ``RADIO = 0`` branch that are read only behind radio-only selects. We proved both
  equivalent to the unmutated ``hfh_rx`` with ``RADIO = 0`` using eqy.

The proof is run from the repository root:

.. code-block:: sh

   dv/mutants/eqy/prove.sh dv/mutants/eqy/hfh_rx_line.eqy M05 build/eqy

``prove.sh`` copies the RTL to a gold and a gate folder, applies the table row to the
gate copy and runs eqy on ``hfh_rx_line.eqy`` (``EQY_JOBS`` sets its job count). Both
sides are flattened with ``prep -flatten``. The mutated wires and the radio-only selects
behind them (``fec_done``, ``fec_stop``, ``kind``, ``parity_fields``) are left unmatched,
because a matched net is a free input to the partitions it drives. Every other net and
register is matched by name, and each of the 11,502 partitions is proven with the
``sat`` strategy (temporal induction, depth 10). eqy must report
``Successfully proved designs equivalent``, otherwise the script fails.

.. list-table::
   :header-rows: 1

   * - Row
     - Result
     - Wall time
     - Process time
   * - M05
     - Proven equivalent, 11,502 of 11,502 partitions
     - 842 s
     - 1,297 s
   * - M06
     - Proven equivalent, 11,502 of 11,502 partitions
     - 846 s
     - 1,300 s

Both ran together with ``EQY_JOBS=3`` on a shared 8-core machine, so the wall times
depend on its load.

``scripts/mutants.py`` itself does not read these proofs, so its run still lists M05 and
M06 as survivors.
