Receive parser
==============

``yl_rx_parse`` takes the frame words of ``yl_mac_rx`` and decides, for every
received frame, whether it is a TCP segment of one of the open sessions. It
parses Ethernet with at most one 802.1Q tag, IPv4 with its options skipped and
the TCP header, checks both checksums, and looks up the 4-tuple in all
sessions in one cycle. A matched segment reserves room for its whole payload
in the egress FIFO of ``yl_host`` once its header is parsed, and the payload
is then streamed there as it arrives, realigned to lane 0. The frame ends with
one receive event for ``yl_tcp_state``, and a copy of the event's header
fields is sent ahead of it. Every frame raises ``rx_frame_o`` and at most one
``rx_drop_o`` bit for the counters.

The parser never stalls its input. Each word is handled in the cycle it is at
the input, and the running checksums, field captures and payload realignment
are updated from it. Two side paths hold state across frames: the option
walker, which reads the MSS and window scale options of a SYN segment, and a
16-entry event queue that keeps events in arrival order while a SYN waits for
its options. The 4-tuple compare is in ``yl_rx_match`` and the option walker
in ``yl_rx_options``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Dir
     - Meaning
   * - ``cfg_i.local_mac``
     - in
     - destination MAC of the engine, ``local_mac[47:40]`` is the first byte
       on the wire
   * - ``sess_cfg_i[s]``
     - in
     - ``local_ip``, ``remote_ip``, ``local_port`` and ``remote_port`` of
       each session (``tuple_cfg_t``)
   * - ``match_en_i[s]``
     - in
     - session ``s`` takes part in the match (the top sets it for every
       session that is not CLOSED)
   * - ``rx_valid_i``, ``rx_word_i``
     - in
     - frame words from ``yl_mac_rx``, see :doc:`units`
   * - ``rx_hint_o``
     - out
     - session of a frame as soon as its 4-tuple has matched
   * - ``rx_hdr_valid_o``, ``rx_hdr_o``
     - out
     - header copy of the next receive event, see `Header copy`_
   * - ``rx_evt_valid_o``, ``rx_evt_o``
     - out
     - one receive event per matched frame
   * - ``pay_valid_o``, ``pay_o``
     - out
     - TCP payload beats, no backpressure
   * - ``egr_room_i``
     - in
     - free bytes in the egress FIFO, see `Egress FIFO`_
   * - ``egr_resv_valid_o``, ``egr_resv_len_o``
     - out
     - reservation of egress room for one segment, its payload length in
       bytes
   * - ``rx_frame_o``
     - out
     - one pulse per received frame
   * - ``rx_drop_o``
     - out
     - at most one bit per frame, indexed by ``rx_drop_e``

Frame checks and drop reasons
-----------------------------

The checks below are applied in the order of the table, and the first one
that fails gives the drop bit of the frame. The Ethernet header is 14 bytes,
or 18 bytes when bytes 12 and 13 hold 0x8100. The tag itself is not checked.
The IPv4 header starts after it, the TCP header starts 4·IHL bytes later, and
the payload starts 4·(data offset) bytes after that. The segment ends at the
IPv4 total length, so Ethernet padding is never part of the checksum or the
payload.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - Order
     - Bit
     - Condition
   * - 1
     - ``RXDROP_ERROR``
     - ``error`` set on the ``eof`` word
   * - 2
     - ``RXDROP_RUNT``
     - ``runt`` set
   * - 3
     - ``RXDROP_LONG``
     - ``too_long`` set
   * - 4
     - ``RXDROP_FCS``
     - ``fcs_bad`` set
   * - 5
     - ``RXDROP_MALFORM``
     - the frame is a single word
   * - 6
     - ``RXDROP_MAC``
     - destination MAC differs from ``cfg_i.local_mac``
   * - 7
     - ``RXDROP_NOT_IPV4``
     - EtherType after the optional tag is not 0x0800, or the IP version is
       not 4
   * - 8
     - ``RXDROP_MALFORM``
     - IHL below 5, total length below 4·IHL, or the total length reaches past
       the last byte before the FCS
   * - 9
     - ``RXDROP_FRAGMENT``
     - MF set or fragment offset not zero
   * - 10
     - ``RXDROP_NOT_TCP``
     - protocol is not 6
   * - 11
     - ``RXDROP_MALFORM``
     - TCP length (total length − 4·IHL) below 20, data offset below 5, or
       4·(data offset) beyond the TCP length
   * - 12
     - ``RXDROP_IP_CSUM``
     - IPv4 header checksum fails
   * - 13
     - ``RXDROP_NO_MATCH``
     - no enabled session has the 4-tuple
   * - 14
     - ``RXDROP_MALFORM``
     - SYN with options while the option walker is busy
   * - 15
     - ``RXDROP_TCP_CSUM``
     - TCP checksum over the pseudo-header and the segment fails

The header checksum is placed after the structural checks because only then is
the whole header known to lie inside the frame. A UDP frame with a bad header
checksum therefore counts as ``RXDROP_NOT_TCP``. A checksum verifies when the
ones' complement sum of the covered 16-bit words, including the checksum
field, is 0xFFFF or 0x0000. The two representations of zero in the checksum
field are both accepted.

A frame is matched when it passes rows 6 to 13 except the checksum (row 12)
and the total-length test of row 8, its word after the data offset byte has
arrived, and it is not a lost SYN. A matched frame produces an event and may
push payload even when a MAC verdict bit, the header checksum, the TCP
checksum or the total length fails. Its drop bit is then ``RXDROP_ERROR``,
``RXDROP_RUNT``, ``RXDROP_LONG``, ``RXDROP_FCS``, ``RXDROP_MALFORM`` (the
frame is shorter than its total length says), ``RXDROP_IP_CSUM`` or
``RXDROP_TCP_CSUM``. A matched frame with every check good raises no drop bit.
A segment refused for egress room is not a drop reason of this unit.

Receive events
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``session``
     - matched session, the lowest index if two enabled sessions share a
       4-tuple
   * - ``frame_ok``
     - none of ``fcs_bad``, ``error``, ``runt`` and ``too_long`` is set
   * - ``ip_ok``
     - the IPv4 header checksum verifies
   * - ``tcp_ok``
     - the TCP checksum verifies and the frame holds the whole segment
   * - ``egress_ok``
     - the egress FIFO had room for the whole payload (see `Egress FIFO`_),
       always set when ``payload_len`` is 0
   * - ``has_payload``
     - ``payload_len`` is not 0 and ``egress_ok`` is set, so the segment
       reserved room and pushed at least one ``pay`` beat
   * - ``flags``, ``seq``, ``ack``, ``wnd``
     - TCP header fields as received, window unscaled
   * - ``payload_len``
     - total length − 4·IHL − 4·(data offset), from the headers
   * - ``mss_valid``, ``mss``
     - MSS option (kind 2, length 4) of a SYN segment
   * - ``wscale_valid``, ``wscale``
     - window scale option (kind 3, length 3) of a SYN segment, values above
       14 are reported as 14

Note that ``payload_len`` comes from the headers and not from the bytes that
were pushed. It equals the number of pushed bytes whenever ``tcp_ok`` and
``has_payload`` are set. When ``tcp_ok`` is clear because the frame is shorter
than its total length, fewer bytes (possibly including FCS bytes) were pushed,
and ``ip_ok``, ``flags``, ``seq``, ``ack``, ``wnd`` and the option fields can
hold stale bytes. You should use an event only when ``frame_ok``, ``ip_ok``
and ``tcp_ok`` are all set. An event with ``has_payload`` set must still be
answered with a verdict, as :doc:`units` requires.

The option fields are zero in every event except that of a SYN segment with
a data offset above 5. For such a segment the options are walked from the
first byte, a NOP advances one byte, EOL or the end of the option area stops
the walk, and any other option is skipped by its length byte. A length below
2 or past the option area stops the walk and keeps what was found before it.
An MSS or window scale option with the wrong length is skipped. When an
option appears twice, the last one wins.

Only one SYN can be walked at a time. The walker is claimed in the cycle after
the data offset byte of a matched SYN and released when that SYN's event
leaves. A second matched SYN with options that arrives in that time is treated
as lost. It produces no event and no payload and is counted as
``RXDROP_MALFORM``. The peer retransmits a lost SYN-ACK, so this costs one
retransmission time in a case that needs two SYN segments within about 50
cycles.

Timing
------

Cycle ``c`` below is the cycle in which the ``eof`` word is at the input, and
cycle ``h`` is the cycle of the word that holds TCP header byte 15 (the end of
the window field).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Cycle
   * - ``rx_frame_o``, ``rx_drop_o``
     - ``c + 1``, for every frame
   * - ``rx_hdr_valid_o``
     - ``h + 1`` when no event is queued and the frame has no SYN options
   * - ``rx_evt_valid_o``
     - ``c + 1`` when no event is queued, the frame has no SYN options and
       ``h`` is before ``c``
   * - ``rx_hint_o``
     - ``p + 2``, where ``p`` is the cycle of the word holding TCP header
       byte 3 (the end of the destination port)
   * - ``egr_resv_valid_o``
     - the cycle after the word that follows the data offset byte
   * - last ``pay`` beat
     - ``c + 1``, or ``c + 2`` in the case given below
   * - SYN event with options
     - at most 50 cycles after the word that follows the data offset byte,
       or two cycles after ``c`` or after the event ahead of it, whichever
       is later

A frame whose ``h`` is its ``eof`` word is shorter than its segment (its
window field ends in the last word), and its event comes in ``c + 2``.

Events leave in arrival order. While a SYN waits for its options, the events
of later frames are queued behind it. A queued event sends its header at the
earliest in the cycle after the event ahead of it, and the event follows one
cycle after its header, or two when its hint must be repeated first. A queued
event therefore leaves two or three cycles after the event ahead of it.
Back-to-back short frames can queue at most 8 events behind a SYN, so 16
entries leave a wide margin, and an assertion checks that the queue never
overflows.

The hint is raised when the tuple matches, the frame has passed rows 6, 7, 9
and 10, and its IHL is 5 or more. Later checks can still drop the
frame, so a hint can be followed by no event. Every event follows a hint for
its own session: the last ``rx_hint_o`` pulse before ``rx_evt_valid_o``
carries the session of the event. For the event of a frame without SYN
options and with nothing queued, the hint comes at least one cycle before the
event. When a later frame's hint has come between an event's hint and the
event, the parser repeats the hint of the queued event one cycle ahead of it,
together with its header when it can. A repeated hint takes the place of a
new hint in the same cycle, and the frame whose hint was replaced gets a
repeat before its own event.

Header copy
-----------

``rx_hdr_valid_o`` carries the fields of the next event ahead of it, so that
``yl_tcp_state`` can read the session's state before the event arrives. For
every event there is exactly one header, and the header comes at least one
cycle before its event. After a header, the next header comes only after that
header's event, never in the same cycle as it. ``rx_hdr_o`` holds every field
of the event except ``frame_ok``, ``ip_ok`` and ``tcp_ok``, which are zero in
the header. ``egress_ok`` is final in the header, but the contract in
:doc:`units` does not promise it.

The header of a frame without SYN options is sent in ``h + 1`` when no event
is queued. With the TCP header in lane 6 of its word, ``h`` is the word of
the data offset byte and the word after it can be the ``eof`` word, so the
parser decides such a frame's event one word early. It uses the terms that
it registers for the decision one word later, and an assertion checks that
the two agree. A SYN with options sends its header once the walker is done,
which for a long option area is after ``c``. An event that waits in the queue
sends its header when it reaches the head of the queue.

Payload stream
--------------

The payload of a matched frame with ``has_payload`` set is pushed on
``pay_o`` as it arrives. Every header length is a multiple of 4 and the
Ethernet header is 14 or 18 bytes, so the payload always starts in lane 2 or
lane 6 of its word. A beat is formed from the upper lanes of one word and the
lower lanes of the next, and is pushed in the cycle after the word that
completes it. The first beat has ``first`` set. Every beat except the last
carries 8 bytes, the last has ``last`` set and a ``keep`` that is contiguous
from lane 0. ``session`` is the matched session in every beat.

The last beat follows the word that holds the last payload byte by one cycle,
unless that word also completes the previous beat. The last beat then comes
one cycle later. When the last payload byte is in the ``eof`` word, this puts
the last beat in cycle ``c + 2``, one cycle after the event. It happens only
when the payload starts in lane 2 and ends in lane 2 or 3 of the ``eof`` word.
A consumer must therefore pair a verdict with its frame by order and not by
cycle.

A frame that is cut short (the total length reaches past the frame) pushes
the bytes it has, up to the end of the frame, and still ends with exactly one
beat with ``last`` set. A frame that reserved room but ends before its first
payload byte pushes one beat with ``keep`` 0x01 and an undefined byte in
``c + 1``, so that every event with ``has_payload`` set has its beats. Its
``tcp_ok`` is clear. Frames that are dropped before the match, a lost SYN and
a segment refused for room push nothing.

Egress FIFO
-----------

The egress FIFO (``yl_host_egress``) stores the beats of every reserved
segment, holds each segment's last beat until ``yl_tcp_state`` has given its
verdict, and sends the payload on ``m_rx`` with ``tuser`` set to the verdict on
the last beat. It never refuses a beat. Instead, the parser takes a segment
only when the FIFO has room for all of it, and the FIFO keeps that room until
the segment's last beat is written. A segment is therefore either delivered
whole or not at all.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Quantity
     - Value
   * - beat store
     - 256 beats of 8 bytes
   * - read pipeline
     - 3 beats beyond the store (two prefetch entries and the output register)
   * - segment records
     - 32, one per reserved segment until its last beat enters the output
       register
   * - ``egr_room_i``
     - 8 · (256 − beats in the store − beats reserved and not yet written),
       or 0 while 32 records are held, registered

The parser samples the room in the cycle before the word that holds the data
offset byte and takes the segment when ``payload_len`` is at most that room.
``egress_ok`` records the outcome. A taken segment with payload raises
``egr_resv_valid_o`` one cycle after the word that follows the data offset
byte, and the FIFO then opens its record and reserves ⌈``payload_len``/8⌉
beats. Each written beat moves one beat from the reservation into the store,
and the last beat releases what is left, which is more than zero only for a
frame cut short. A segment that does not fit reserves nothing, pushes nothing
and gets an event with ``egress_ok`` and ``has_payload`` clear, so
``yl_tcp_state`` drops it without acknowledgement and the peer sends it
again.

The room is a safe bound for three reasons:

* The beats still in flight from the previous frame (its last beat can come
  in ``c + 2``) are already counted, because they belong to that frame's
  reservation.
* Only the parser's own reservations lower the room, and the room seen at a
  data offset word includes every reservation made three or more cycles
  earlier. Two data offset words are at least six cycles apart and a
  reservation follows its data offset word by at most two cycles, so the
  room seen always includes the previous segment. An assertion checks it.
* The consumer can only raise the room, so a room that lags by two cycles
  never overstates it.

The verdicts arrive in the order of the events with ``has_payload`` set,
which is the order of the records, and each record exists before its event
leaves. The FIFO therefore pairs the n-th verdict with the n-th record,
whether the verdict comes before or after the segment's last beat.

Pipeline
--------

Every input word contributes its 16-bit pairs to two running ones'
complement sums, one over the IPv4 header and one over the TCP pseudo-header
and segment. The pairs of a word are reduced with a carry-save tree whose
carries wrap from bit 15 to bit 0, followed by one 16-bit end-around-carry
add. The pseudo-header takes the total length field, the protocol byte and
both addresses from the frame, and the complement of 4·IHL is added once, so
no separate subtraction is needed. In cycle ``c`` the TCP sum is closed with
the first two pairs of the ``eof`` word in a three-operand add, because the
FCS occupies the last four valid bytes and no segment byte can lie in lanes 4
to 7 of that word.

The offsets of the TCP header, the payload and the segment end are each
formed by one add in the cycle after their fields are captured. The 4-tuple
is compared in six 16-bit halves (source and destination address, high and
low, and the two ports). Each half is compared with every session in the
cycle its word is at the input, straight from the input word, and the 32
results of each half are registered. In the word after the destination port
(the lookup cycle), ``yl_rx_match`` only ANDs the six registered vectors with
``match_en_i`` and picks the lowest matching session in a five-level tree.
The hint and the session are registered from there. The decision to emit an
event and push payload is taken in the cycle of the word after the data
offset byte, which is also the earliest word that can hold options or
payload. The egress room is compared as ``tcp_len − room ≤ 4·(data offset)``
with the difference registered one cycle earlier, so the data offset word
needs no add in front of the compare.

Reset
-----

Every control register is reset, as are the header captures and the option
buffer. While ``rst_ni`` is low every output is low. A frame that was in
progress when reset was asserted is lost without a frame pulse, event or last
beat, and a word with ``sof`` in the first cycle after release starts a new
frame normally.

Verification
------------

The unit testbench in ``dv/unit/rx_parse`` drives ``rx_word_t`` words as
``yl_mac_rx`` presents them, with random gaps of zero to three idle cycles.
Its frame generator covers tagged and untagged frames, IP options, payloads of
0 to 1460 bytes, padding, both checksums corrupted, fragments, non-IPv4 and
non-TCP frames, wrong MAC addresses, unmatched and duplicated tuples, bad
lengths and data offsets, frames cut short with and without /E/, MAC verdict
bits, and SYN segments with random option layouts including NOP, EOL,
unknown, broken and full-length NOP areas. The egress room is drawn per frame
and changes at random in one word out of ten, so segments are both taken and
refused. A reference parser written from this page predicts the drop bit, the
event, the hint, the reservation and the payload of every frame, with its own
checksum arithmetic. The scoreboard checks every output in order, the exact
cycle of every frame pulse, drop bit, non-SYN event, match hint, reservation
and last beat, the bound on SYN events, and that every event follows a hint
for its session. It also checks that headers and events alternate, that each
header comes at least one cycle before its event with the same fields, and
the exact header cycle of every event that leaves in ``c + 1``. The only
timing input taken from the design is the cycle in which the walker was
released, which decides whether a later SYN is lost.

A second testbench in ``dv/unit/rx_parse/egress`` connects the parser to
``yl_host_egress``, answers every event with payload by a verdict two cycles
later, and collects what comes out on ``m_rx``. Its directed cases stall the
consumer, fill the store from the quantities in `Egress FIFO`_ so that a
given number of beats is free, and send a target segment. A target that
misses by its last beat, or arrives with no room at all (also right behind
the segment that used up the room), must be refused with ``egress_ok``
clear, and one that fits exactly must be taken. A 33rd segment while 32
records are held must be refused. After each case the consumer is released
and every taken segment must come out once, whole, in order and with
``tuser`` high, and a refused segment must not come out at all.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Traffic
   * - ``smoke``
     - 300 matched frames, about 10 % SYN
   * - ``mix``
     - 10 000 frames of every kind, gaps of 0 to 3 cycles
   * - ``mix_gapless``
     - as ``mix`` with every ``sof`` in the cycle after the previous ``eof``
   * - ``errors``
     - 10 000 frames, three quarters of them faulty
   * - ``minsize_b2b``
     - 10 000 minimum-size frames back to back
   * - ``syn_busy``
     - 6000 frames, 60 % SYN, so the walker is often busy
   * - ``large``
     - 1000 frames with payloads up to 1460 bytes
   * - ``reset``
     - 2000 frames, then 20 resets in mid-frame, each followed by a frame in
       the first cycle after release
   * - ``egress/room``
     - the directed room cases above, parser and egress together
   * - ``egress/room_random``
     - 600 segments of 0 to 1460 bytes with a random consumer and long
       stalls, taken segments judged by their events

Results
~~~~~~~

The figures below are from one run of every test on its fixed seed in
``tests.list``, in which every test passed. The whole set takes about three
minutes on two cores.

.. list-table::
   :header-rows: 1
   :widths: 18 11 11 11 11 12 14 12

   * - Test
     - Frames
     - Events
     - SYN walks
     - Lost SYNs
     - Deepest event queue
     - Headers in h + 1
     - Refused for room
   * - ``smoke``
     - 300
     - 300
     - 29
     - 0
     - 2
     - 264
     - 11
   * - ``mix``
     - 10 000
     - 7801
     - 1242
     - 37
     - 4
     - 6282
     - 370
   * - ``mix_gapless``
     - 10 000
     - 7712
     - 1182
     - 67
     - 5
     - 6167
     - 366
   * - ``errors``
     - 10 000
     - 5256
     - 1336
     - 83
     - 4
     - 3682
     - 197
   * - ``minsize_b2b``
     - 10 000
     - 9001
     - 863
     - 50
     - 6
     - 7581
     - 8
   * - ``syn_busy``
     - 6000
     - 5401
     - 2633
     - 599
     - 4
     - 2225
     - 146
   * - ``large``
     - 1000
     - 998
     - 78
     - 2
     - 2
     - 909
     - 180
   * - ``reset``
     - 4131
     - 3250
     - 509
     - 18
     - 4
     - 2650
     - 139

The longest SYN event seen came 44 cycles after its ``eof``. Every event
without SYN options and with nothing queued came in ``c + 1``, with its header
in ``h + 1``. In the ``mix`` test 462 of the 4483 frames that pushed payload
had their last beat in ``c + 2``. In ``egress/room`` every directed case
refuses or takes its target as stated above, and in ``egress/room_random``
218 segments are taken and delivered whole and 254 are refused for room.

The unit alone was synthesized and placed on ASAP7 at 2.353 ns, with the
same port budget as the top (``make unit_place UNIT=yl_rx_parse``, see
:doc:`synthesis`). After global placement the worst setup slack at the slow
corner is +265.3 ps, on the path from ``match_en_i`` through the lookup and
the early header decision into the event queue. The lookup cycle has +620 ps
to ``rx_hint_o``.
