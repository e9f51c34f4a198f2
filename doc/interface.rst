Interface
=========

This page specifies what is seen at the ports and registers of ``yl_toe``.
Types and encodings are those of ``rtl/yl_pkg.sv`` and addresses those of
``rtl/yl_reg_pkg.sv``. The register fields are listed in
:doc:`registers`, and the TCP behaviour in :doc:`tcp`.

Clock and reset
---------------

The block has one clock, ``clk_i``, and one reset domain. ``rst_ni`` is an
asynchronous active-low reset. Its assertion takes effect at once. Its release
passes through a two-stage synchronizer, and the registered outputs take one
more edge, so the block leaves reset at the third rising edge of ``clk_i`` at
which ``rst_ni`` is sampled high. The cycle after that edge is the first cycle
out of reset. A master may present a transfer in any cycle, and it is taken
in the first cycle out of reset at the earliest.

While the block is in reset:

* every ready and valid output is low, so no port accepts or presents a transfer,
* the transmit lane carries /E/ in all eight lanes (``xgmii_txc_o`` = 0xFF,
  ``xgmii_txd_o`` = 0xFEFEFEFEFEFEFEFE), so a frame cut by the reset can never
  look valid on the wire,
* the receive lane is ignored, and a frame in progress is lost without a count.
  The lane is sampled from the third rising edge, so a frame whose /S/ is in
  the cycle before the first cycle out of reset is received and counted,
* every session returns to CLOSED, every counter and register returns to its
  reset value, templates are invalid and pending events are cleared.

From the first cycle out of reset the transmit lane carries idle and every
port accepts transfers. Nothing of the previous state survives a reset, so
software must configure the block again.

The host ports behave as follows. A master that is not reset with the block
sees the reset only through these ports, so it must abandon every transfer
that the reset cut.

.. list-table::
   :header-rows: 1
   :widths: 16 20 28 36

   * - Port
     - In reset
     - First cycle out of reset
     - Transfer cut by the reset
   * - register port
     - ``AWREADY``, ``WREADY``, ``ARREADY``, ``BVALID`` and ``RVALID`` low
     - ``AWREADY``, ``WREADY`` and ``ARREADY`` high, so an address or data
       presented in this cycle is taken at its end
     - a write whose address or data was taken, or a read whose address was
       taken, gets no response
   * - order path
     - ``s_order_tready_o`` low
     - ``s_order_tready_o`` high
     - the beats taken are lost and nothing reports them. The next beat
       taken is the first beat of a packet, and that packet is dropped as
       ODROP_STATE because every session is CLOSED
   * - received payload
     - ``m_rx_tvalid_o`` low
     - ``m_rx_tvalid_o`` low, the FIFO is empty
     - a segment cut by the reset never gets its last beat
   * - event queue
     - ``evt_valid_o`` low
     - ``evt_valid_o`` low, no event is pending
     - a beat that was presented and not taken is lost with every pending
       event

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 8 10 57

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock, 390.625 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``tick_i``
     - in
     - 1
     - timer tick, high for one cycle per tick. A timer expires in a cycle in
       which ``tick_i`` is high
   * - ``xgmii_rxd_i``, ``xgmii_rxc_i``
     - in
     - 64, 8
     - 25GMII receive lane, lane 0 in bits 7:0 and control bit 0
   * - ``xgmii_txd_o``, ``xgmii_txc_o``
     - out
     - 64, 8
     - 25GMII transmit lane, driven from a register
   * - ``strat_valid_i``, ``strat_ready_o``
     - in, out
     - 1, 1
     - strategy request handshake
   * - ``strat_op_i``
     - in
     - 2
     - ARM, BIND, COMMIT or CANCEL
   * - ``strat_session_i``, ``strat_template_i``
     - in
     - 5, 4
     - session and template of an ARM
   * - ``strat_field_i``, ``strat_value_i``
     - in
     - 2, 64
     - late field and value of a BIND
   * - ``strat_rsp_valid_o``
     - out
     - 1
     - response, a fixed number of cycles after its request
   * - ``strat_rsp_op_o``, ``strat_rsp_accepted_o``, ``strat_rsp_reason_o``
     - out
     - 2, 1, 4
     - request type answered, accepted flag and refusal reason
   * - ``strat_disarm_o``
     - out
     - 1
     - the block disarmed, withdrew or aborted the speculative frame
   * - ``s_order_t*``
     - in/out
     - 
     - AXI4-Stream slave, ``tdata`` 64, ``tkeep`` 8, ``tlast``, ``tdest`` 5
   * - ``m_rx_t*``
     - out/in
     - 
     - AXI4-Stream master, ``tdata`` 64, ``tkeep`` 8, ``tlast``, ``tdest`` 5,
       ``tuser`` 1
   * - ``evt_valid_o``, ``evt_ready_i``
     - out, in
     - 1, 1
     - event stream handshake
   * - ``evt_session_o``, ``evt_code_o``, ``evt_reason_o``, ``evt_count_o``
     - out
     - 5, 3, 8, 8
     - event beat
   * - ``s_axil_*``
     - in/out
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data

Every handshake follows the AXI rule: a transfer takes place in a cycle in
which valid and ready are both high, and valid, once high, stays high with
stable data until the transfer.

A build with ``NumSessions`` below 32 has sessions 0 to ``NumSessions - 1``
only. An ARM of a higher session on ``strat_session_i`` must not be
presented. An order packet for one is dropped as ODROP_STATE, and its session
registers are unmapped.

25GMII transmit
---------------

Lane ``n`` is ``xgmii_txd_o[8n+7:8n]`` with control bit ``xgmii_txc_o[n]``,
and lane 0 is sent first. Every frame begins with a word holding /S/ in lane 0
and the preamble and SFD in lanes 1 to 7 (0x55 six times, then 0xD5). The
Ethernet frame follows from lane 0 of the next word. Frames shorter than
60 bytes are padded with zero bytes to 60. The FCS follows the last byte and
/T/ follows the FCS in the same or the next word. Lanes after /T/ and words
between frames carry idle (0x07, control bit set).

The inter-packet gap is counted in lanes from /T/ up to the next /S/. Because
/S/ is only placed in lane 0 of a word, the gap is kept at an average of 12
lanes by a deficit idle count between 0 and 7, as the eight-lane
reconciliation sublayers of IEEE 802.3 (clause 81.3.1.4) do. A single gap is
therefore never below 5 lanes, and at most two idle words separate the /T/
word from the next /S/ word.

A speculative frame that is cancelled while on the wire ends early. Its last
word holds the complement of the FCS of the bytes sent so far in the four
lanes after the last byte sent, followed by /E/ (0xFE, control bit set). A
receiver therefore sees a bad FCS and an error, and drops the frame.

Frames sent
~~~~~~~~~~~

Every frame is an IPv4 TCP segment built from the session's registers:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Ethernet destination, source
     - the session's next-hop MAC, the global local MAC
   * - 802.1Q tag
     - present when the session's VLAN enable bit is set, TCI from the register
   * - IPv4
     - version 4, IHL 5, DSCP and ECN 0, identification 0, DF set, fragment
       offset 0, TTL from ``IP_TTL``, protocol 6, addresses from the session
   * - TCP ports
     - source the session's local port, destination its remote port
   * - TCP window
     - the 16-bit value of ``RCV_WND`` on every segment
   * - TCP checksum
     - always computed, 0x0000 when the sum folds to zero, never 0xFFFF

.. list-table::
   :header-rows: 1

   * - Frame
     - Flags
     - Sequence
     - ACK field
     - Payload and options
   * - SYN
     - SYN
     - ISS
     - 0
     - options MSS (kind 2, the session's MSS), NOP, window scale (kind 3,
       the session's shift when its WSCALE_EN bit is set, otherwise the
       global shift), data offset 7
   * - data (new, retransmitted or speculative)
     - ACK, PSH
     - first byte of the segment
     - ``rcv_nxt`` when built
     - the segment, at most the effective MSS
   * - pure or duplicate ACK
     - ACK
     - ``snd_nxt``
     - ``rcv_nxt``
     - none
   * - window probe
     - ACK
     - ``snd_una`` - 1
     - ``rcv_nxt``
     - none
   * - FIN
     - FIN, ACK
     - ``snd_nxt``
     - ``rcv_nxt``
     - none
   * - RST
     - RST, ACK
     - ``snd_nxt``
     - ``rcv_nxt``
     - none
   * - RST answer in SYN_SENT
     - RST
     - ACK value of the segment answered
     - 0
     - none

25GMII receive
--------------

A frame may begin with /S/ in lane 0 or lane 4, followed by six 0x55 and 0xD5.
It ends at /T/. The frame is checked and dropped, with the payload it pushed
marked bad, when its FCS is wrong, when /E/ or another control character
appears before /T/, when it is shorter than 64 bytes including the FCS, or when
it is longer than 1522 bytes including the FCS. Frames may arrive back to back
with any gap the transmit rule above allows.

A frame is taken for a session when its destination MAC is the local MAC, it
carries IPv4 (with or without one 802.1Q tag) with a good header checksum and
no fragmentation, protocol TCP, and its addresses and ports match a session
that is not CLOSED (destination IP and port are the session's local ones).
Every other frame is dropped and counted by reason. IPv4 options are skipped.
The TCP checksum covers the pseudo-header and the segment as bounded by the
IPv4 total length, so Ethernet padding is never part of the payload.

Strategy port
-------------

The strategy port sends pre-armed order frames. You write an order template
over the register port (see `Order templates`_), arm it for a session, bind
its late fields, and commit it. The frame is staged at the arm, so the commit
only starts it, and a bind may arrive while the frame is already on the wire.

``strat_ready_o`` is high in every cycle out of reset, so every request is
taken in the cycle it is presented. Each request gets exactly one response,
``STRAT_RSP_LATENCY`` (3) cycles after the request cycle, in request order.
Requests are decided in order, and each one sees the state left by every
earlier request, so a BIND or COMMIT may follow its ARM in the next cycle. A
refused request changes nothing.

.. list-table::
   :header-rows: 1

   * - Request
     - Accepted when
     - Effect
   * - ARM (session, template)
     - every arm check passes (below)
     - the frame is staged and the port reserved
   * - BIND (field, value)
     - a frame is armed or on the wire, the field is used in its template and
       the request is at least two cycles before the field's first byte would
       be on the transmit lane
     - the field's bytes are the low ``width`` bytes of ``value``, most
       significant first on the wire
   * - COMMIT
     - a frame is armed and not yet committed, and its session is ESTABLISHED
       in the commit cycle
     - the frame is the next frame to start
   * - CANCEL
     - a frame is armed, or on the wire in a cycle before its last payload word
       is on the transmit lane
     - the frame is disarmed, withdrawn, or ended with /E/

A BIND, COMMIT or CANCEL with no frame armed or on the wire is refused with
``REFUSE_NOT_ARMED``. While a frame is armed or on the wire, up to and
including its commit point, a BIND of an unused field is refused with
``REFUSE_BAD_FIELD``, and a BIND too late for its field with
``REFUSE_TOO_LATE``. A COMMIT of a frame already committed is refused with
``REFUSE_NOT_ARMED``, and a COMMIT in a cycle in which the session is not
ESTABLISHED with ``REFUSE_NOT_ESTAB``. A CANCEL in the cycle of the last
payload word or later is refused with ``REFUSE_TOO_LATE``. A BIND may repeat a
field, and the last accepted value before the field's word leaves is sent.

Arm checks
~~~~~~~~~~

An ARM is refused with the first reason in the table that applies, and a
refused ARM also raises an ARM_REFUSED event with that reason.

.. list-table::
   :header-rows: 1
   :widths: 8 28 64

   * - Order
     - Reason
     - Condition
   * - 1
     - ``REFUSE_SPEC_BUSY``
     - another speculative frame is armed or on the wire
   * - 2
     - ``REFUSE_NOT_ESTAB``
     - the session is not ESTABLISHED
   * - 3
     - ``REFUSE_CLOSE_PEND``
     - a CLOSE of the session is pending
   * - 4
     - ``REFUSE_INGRESS_OPEN``
     - the first beat of an order packet of the session is taken in the
       ARM's request cycle, or an earlier packet of the session was admitted
       and has not reached its last beat. A packet that is being dropped no
       longer counts after its first beat
   * - 5
     - ``REFUSE_UNSENT``
     - committed bytes of the session are not yet sent
   * - 6
     - ``REFUSE_RETRANSMIT``
     - a retransmission of the session is in progress, from the RTO expiry
       or third duplicate ACK that starts it until its last segment has been
       sent or withdrawn because an ACK covers it. A go-back whose first
       resend is withdrawn that way ends there, with nothing sent
   * - 7
     - ``REFUSE_TEMPLATE``
     - the template is invalid or longer than the effective MSS
   * - 8
     - ``REFUSE_WINDOW``
     - ``snd_una + snd_wnd - snd_nxt`` is below the template length
   * - 9
     - ``REFUSE_ROOM``
     - the session's free buffer space, as in its ROOM register, is below
       the template length, or its record ring is full

A packet stays open for the check until its commit is in the session state,
so that an ARM always sees it as open or as unsent. With the last beat taken
on ``s_order_t*`` in cycle ``L``, an ARM whose check cycle is ``L + 5`` or
earlier is refused with ``REFUSE_INGRESS_OPEN``. From check cycle ``L + 6``
on it is refused with ``REFUSE_UNSENT`` until the packet has been sent, unless
the retransmit buffer held beats of the packet back (it does so only while its
line write queue is full), which moves the boundary later by the cycles held
and may give ``REFUSE_INGRESS_OPEN`` there too.

The checks read the session's state in one cycle, the check cycle, which is
the cycle after the ARM's request cycle. An ACK or window update whose last
FCS byte is on ``xgmii_rxd_i`` in cycle ``c`` is seen by an ARM whose check
cycle is ``c + 5`` or later, and never by one whose check cycle is ``c + 3``
or earlier. With the check cycle in ``c + 4`` the order is free.

Once the FIN of a session has passed its commit point, an ARM of the session
is refused with ``REFUSE_CLOSE_PEND`` until the new state reaches the arm
check, and with ``REFUSE_NOT_ESTAB`` after that. The order is free in the
cycle of the change.

Room and records freed by an ACK follow the reclaim of the retransmit buffer,
which frees at most one record a cycle. A record whose resend is granted or
on the wire is not reclaimed until that resend has ended, even when an ACK
already covers it. The first record it holds back is freed two cycles after
the retransmission stops counting as in progress, so an ARM whose check
cycle falls in the two cycles after the last ``REFUSE_RETRANSMIT`` answer of
that retransmission can be refused with ``REFUSE_ROOM`` although every
record of the session is acknowledged.

Reservation and start
~~~~~~~~~~~~~~~~~~~~~

An ARM accepted in request cycle ``r`` stops every other frame from starting
after cycle ``r + 3``: no /S/ of another frame appears on the transmit lane
from cycle ``r + 4`` on while the reservation lasts. A frame that started
earlier finishes. The port is reserved from then until the committed frame
starts, a CANCEL, a disarm, or the reservation limit. The limit lapses in the
cycle of the ``RESV_LIMIT``-th ``tick_i`` after the ARM's response (the lapse
cycle ``L``, ``r + 4`` or later), or in cycle ``r + 3`` when ``RESV_LIMIT`` is
0. The frame stays armed. Another frame can be granted from cycle ``L + 1``,
so its /S/ is on the lane in cycle ``L + 3`` at the earliest.

The frame can start from cycle ``r + 3``. A COMMIT in cycle ``t`` then puts
/S/ of the armed frame on ``xgmii_txd_o`` in cycle ``max(t, r + 3) + 2`` when
the port is reserved and idle, that is when the /T/ or /E/ word of the last
frame on the lane was in cycle ``max(t, r + 3) - 1`` or earlier and no other
frame has started since. A COMMIT on a busy port makes the armed frame the
next frame to start, with /S/ at most the longest configured frame plus 3
cycles after cycle ``max(t, r + 3)``. A COMMIT in the lapse cycle ``L`` or
in ``L + 1`` still counts as a COMMIT on a reserved port, because no other
frame is granted before ``L + 1`` and a COMMIT wins over a grant in its own
cycle. From a COMMIT in ``L + 2`` on, a frame granted in between goes first.
The length of a
frame is the number of words it occupies on the lane, from its /S/ word
through its /T/ word.

Late fields and the fixup word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The frame's TCP checksum is sent before its payload, so it is computed at the
arm from the template's stored payload sum. The last two payload bytes of
every template are a fixup word. As fields are bound, the fixup word is
rewritten so that the ones' complement sum of the payload stays equal to the
template's: fixup = template fixup + sum of the placeholder bytes - sum of the
bound bytes, in ones' complement arithmetic, where a byte at an even payload
offset is the high byte of its 16-bit word and a byte at an odd offset the low
byte. Either representation of zero in the fixup gives a frame that verifies,
and the TCP checksum field is 0x0000, never 0xFFFF, when the checksum
computes to zero.

The bytes of a BIND accepted in cycle ``t`` go out in their own word, which
is on the transmit lane in cycle ``t + 2`` or later. The fixup word follows
the same rule, so a field and the fixup in one word reach the lane in the
same cycle.

Every used field must be bound before its first byte is two cycles from the
lane. A frame whose used field is still unbound at that point is ended with
/E/ as a cancel would end it, no later than the word before the field, so
no placeholder byte is sent. An ARM_REFUSED event with reason
``REFUSE_TOO_LATE`` and a pulse on ``strat_disarm_o`` report it. A default
value must therefore be bound explicitly.

Cancel
~~~~~~

A CANCEL of an armed frame that is not committed disarms it and releases the
reservation. A CANCEL after the COMMIT in a cycle in which /S/ of the frame
is not yet on the lane withdraws the frame, and none of its words is sent.
A CANCEL in a later cycle, before the cycle in which the last payload word is
on the lane, aborts the frame: in the next cycle the lane carries, instead of
the frame's word, the complement of the FCS of the bytes sent so far in lanes
0 to 3, /E/ in lane 4 and idle in lanes 5 to 7. A CANCEL in the cycle of the
last payload word or later is refused and the frame completes.

Commit point
~~~~~~~~~~~~

The commit point of a speculative frame is the cycle in which its last
payload word is on the transmit lane. There the session's commit tail and
``snd_nxt`` advance by the template length, and the payload as sent, with
its bound fields and fixup word, becomes part of the session's send stream.
A later retransmission sends exactly these bytes. A withdrawn or aborted
frame changes no sequence variable. An ACK that covers bytes of a frame
still before its commit point is beyond ``snd_nxt`` and is refused.

An exit from ESTABLISHED whose kill cycle (see `Disarm`_) is the commit
point's cycle does not stop the commit. The frame completes and is committed
in that cycle, so the RST of an ABORT or the retry limit carries ``snd_nxt``
advanced by the template length, which is the sequence number the peer
expects next. With the kill cycle one cycle before the commit point, the
frame is aborted as `Disarm`_ gives, nothing of it is committed, and the RST
carries ``snd_nxt`` from before the frame, which the peer expects because it
drops the aborted frame. With the kill cycle after the commit point, the
frame was committed first and the RST carries the advanced ``snd_nxt``.

The frame counts as armed or on the wire until its commit point or its abort
word. An ARM whose check cycle is at or before that cycle is refused with
``REFUSE_SPEC_BUSY``, and a later one is checked as usual. A BIND of a used
field in the commit point's cycle is refused with ``REFUSE_TOO_LATE`` and a
later one with ``REFUSE_NOT_ARMED``. A CANCEL from the commit point up to the
cycle after the frame's /T/ word is refused with ``REFUSE_TOO_LATE`` and a
later one with ``REFUSE_NOT_ARMED``. Once a frame is disarmed, withdrawn or
aborted, every BIND, COMMIT and CANCEL is refused with ``REFUSE_NOT_ARMED``.

Disarm
~~~~~~

Every exit of the armed session from ESTABLISHED (an accepted RST, an ABORT,
the retry limit) acts on the frame in one cycle, its kill cycle ``k``. It
disarms an armed frame, withdraws a committed frame whose /S/ is not yet on
the lane, and aborts a frame on the lane whose commit point is in cycle
``k + 1`` or later, so the abort word replaces the frame's word in cycle
``k + 1``. A frame whose commit point is in cycle ``k`` or earlier completes
and is committed, no disarm is reported, and the session, now closed, never
sends it again.

For the retry limit, with ``tick_i`` high in the expiry cycle ``n``, the kill
cycle is ``n + 5`` while no other timer expiry, host command or receive event
is handled ahead of it. Each cycle that it waits behind one moves ``k`` a
cycle later. A frame whose commit point is in ``n + 6`` or later is then
aborted, with its abort word and ``strat_disarm_o`` both in cycle ``n + 6``,
and one whose commit point is in ``n + 5`` or earlier completes and is
committed.

For an accepted RST whose last FCS byte is on ``xgmii_rxd_i`` in cycle ``c``,
the kill cycle is ``c + 4`` or ``c + 5``, the cycle from which the arm checks
see the session's new state (see `Arm checks`_). A frame whose commit point
is in ``c + 6`` or later is aborted, one whose commit point is in ``c + 4``
or earlier completes and is committed, and with the commit point in
``c + 5`` the order is free, so the frame is either aborted or committed.

A CLOSE of the armed session disarms an armed frame, withdraws a committed
frame whose /S/ is not yet on the lane, and lets a frame on the wire complete
before the FIN. A disarm, withdrawal or abort made by
the block raises ``strat_disarm_o`` for one cycle, in the cycle after the one
in which it acts (``k + 1`` for an exit from ESTABLISHED), and an ARM_REFUSED
event with reason ``REFUSE_NOT_ESTAB`` (exit from ESTABLISHED),
``REFUSE_CLOSE_PEND`` (CLOSE) or ``REFUSE_TOO_LATE`` (unbound field). A later
BIND, COMMIT or CANCEL is refused with ``REFUSE_NOT_ARMED``.

Order path
----------

Each packet on ``s_order_t*`` is one order for the session in ``tdest``.
``tkeep`` must be all ones on every beat but the last and contiguous from
lane 0 on the last. A packet is decided at its first beat. It is taken when
its session is ESTABLISHED with no CLOSE pending, no speculative frame of the
session is armed or on the wire, and the session's bank and record ring have
room for a full effective MSS. Otherwise, or when it is longer than the
effective MSS or breaks the ``tkeep`` rule, it is drained at full rate and
dropped whole, counted by reason and reported by an ORDER_DROPPED event whose
reason bit is the ``order_drop_e`` value. :doc:`registers` lists the reasons,
which one is counted when several apply, and when a packet that breaks a rule
after its first beat is reported. ``s_order_tready_o`` never depends
on the condition of one session, so one session cannot block the others. A
taken packet becomes one TCP segment, committed at its last beat. Packets
that are taken are also accepted at one beat a cycle, whatever the order of
their sessions, while their sessions have room, so ``s_order_tready_o`` is
high in every cycle of a stream of admissible packets.

Received payload
----------------

``m_rx_t*`` carries the payload of every TCP segment that matched a session,
realigned to lane 0, in arrival order, with ``tdest`` the session. ``tkeep``
is all ones on every beat but the last. ``tuser`` is meaningful on the last
beat only. It is high when the segment was accepted in order with every check
good, and low when the segment must be discarded (bad FCS, bad checksum, out
of order, partly old, or not acceptable in the session's state). A segment
delivered with ``tuser`` high is acknowledged by the first frame of its session
whose descriptor the builder takes after the delivery. A frame prepared
earlier (behind a long frame, or held through a port reservation) carries the
older ``rcv_nxt``. A receive frame ends at its /T/ or at the first other control character
after its start, such as an /E/, which also marks it bad. The last beat of its
segment is presented no earlier than the cycle after that end, so a frame cut
by /E/ in its payload ends its segment, with ``tuser`` low, before the bytes
that follow the /E/ on the lane. The FIFO holds 2048 bytes of payload in at
most 32 segments, not counting up to three beats in its read pipeline, one of
which is the beat on ``m_rx_t*``. A segment that does not fit when its header
arrives is left out whole, is never acknowledged and is sent again by the
peer.

Event queue
-----------

The event queue reports what happened to each session. Each session has one
pending entry for each code in the table below, so no event is lost however
long ``evt_ready_i`` stays low. A repeat of a code whose entry is still
pending is merged into it. The beat then carries the number of merged events
in ``evt_count_o``, which saturates at 255, and the OR of their reasons in
``evt_reason_o``. Events of one code and session raised by two units in one
cycle are merged the same way. Once an entry has been moved to ``evt_*`` it is no longer merged, and a
repeat starts a new entry that is delivered after the beat on the port.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Event
     - Reason
   * - 0
     - ESTABLISHED
     - zero
   * - 1
     - PEER_CLOSED
     - zero
   * - 2
     - RETRANSMIT
     - bit 0 for an RTO expiry, bit 1 for a fast retransmit
   * - 3
     - ARM_REFUSED
     - the ``refuse_e`` value of the refusal or disarm
   * - 4
     - ORDER_DROPPED
     - bit ``order_drop_e`` of the drop reason
   * - 5
     - CLOSED
     - zero
   * - 6
     - RESET
     - zero

Sessions are served round-robin. After a beat of session ``s`` is loaded onto
``evt_*``, the next beat is taken from the first session after ``s``, in
increasing order and wrapping from 31 to 0, that has an entry pending. Within
a session the pending codes are delivered in code order, so ESTABLISHED comes
first and CLOSED and RESET come last. Note that an ARM_REFUSED or
ORDER_DROPPED raised after a RESET, while the session is already CLOSED, is
therefore delivered ahead of that RESET.

Merged ARM_REFUSED reasons are values, not bits, so the OR of two reasons can
name neither of them. The ARM_REFUSED counters of :doc:`registers` give exact
figures per reason.

An OPEN is refused with SLVERR while the session has a CLOSED or RESET event
pending, on ``evt_*``, or raised in the cycle in which the OPEN is checked.
Read the queue dry of those events before you open the session again, so its
events always leave the queue in the order they happened. Bit 12 of the
session's STATE register and bit 0 of STATUS are set while any event of the
session (or of any session) is pending or on ``evt_*``.

Register port
-------------

The AXI4-Lite port takes the write address and data in either order or
together, and holds one write and one read at a time. Every access completes.
A write to an unmapped address, a read-only register, a session's
configuration while the session is not CLOSED, a refused command, or a
template that is armed or on the wire ends with SLVERR and changes nothing.
A write with any byte strobe clear ends with SLVERR and changes nothing. A
read of an unmapped address returns zero with SLVERR. When a read and a write
of the same register are in progress together, the order is free, so the read
may return the value from before or after the write.

Order templates
---------------

Each of the 16 order templates has a descriptor and a payload of up to 256
bytes (addresses in :doc:`registers`). A payload write carries four payload
bytes, the byte at the lowest offset in ``WDATA[7:0]``. The payload bytes are
sent in offset order. The last two bytes of the payload (offsets ``LEN - 2``
and ``LEN - 1``) are the fixup word, and the template's stored payload sum is
the ones' complement sum of its ``LEN`` bytes as written, with a zero byte
appended when ``LEN`` is odd.

Setting ``VALID`` makes the template armable. The write that sets it ends with
SLVERR, and the template stays invalid, when ``LEN`` is below 3 or above 256,
when a used field has a width of 0 or above 8, reaches past offset ``LEN - 3``
into the fixup word, or overlaps another used field. You can rewrite the
payload and descriptor of a template that is valid while it is not armed or on
the wire, and its stored sums follow every write. A write of ``LEN`` or a
field of a valid template that would break the rules above ends with SLVERR
and changes nothing. A write to a template that is armed or on the wire ends
with SLVERR and changes nothing. Each template write takes about 24 cycles
before its response, because the stored sums are recomputed from the whole
template.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - ARM in cycle ``r`` and the first beat of an order packet of the same
       session taken in cycle ``r``
     - the packet is taken and the ARM is refused with REFUSE_INGRESS_OPEN
   * - ARM in cycle ``r`` and an order packet of the same session whose first
       beat is taken in ``r + 1`` or later
     - the packet is dropped whole as ODROP_SPEC
   * - BIND one cycle before its field's first byte would be on the lane
     - the BIND is refused with REFUSE_TOO_LATE, and the frame ends with /E/
       unless an earlier BIND set the field
   * - COMMIT in the cycle of a CLOSE command of the armed session
     - the COMMIT is refused with REFUSE_NOT_ARMED and the frame is disarmed
   * - COMMIT and an ABORT or CLOSE written over the register port
     - the order is free until ``strat_disarm_o``, so a COMMIT after the
       write response may still be accepted. The frame is then withdrawn,
       aborted, or completes, as "Disarm" says
   * - COMMIT and a window update or ACK of the armed session
     - the COMMIT is accepted, the window was checked at the ARM
   * - template write and an ARM of that template
     - the order is free, and the write ends with SLVERR if the ARM is
       accepted first
   * - COMMIT and an accepted RST, ABORT or retry limit of the armed session
     - the COMMIT is refused and the frame is disarmed
   * - CANCEL in the cycle the frame's last payload word is on the lane
     - refused, the frame completes
   * - CANCEL in the kill cycle ``k`` of an accepted RST, ABORT or retry
       limit of the armed session (see `Disarm`_)
     - the CANCEL is decided as if alone. Before the commit point it is
       accepted and the frame is disarmed, withdrawn or aborted as `Cancel`_
       gives, and neither ``strat_disarm_o`` nor an ARM_REFUSED event reports
       the kill. From the commit point on, the CANCEL is refused as
       `Commit point`_ gives and the frame completes and is committed as
       `Disarm`_ gives
   * - CANCEL in cycle ``t`` and an order packet of the session
     - a packet whose first beat is taken in ``t``, or in ``t + 1`` when the
       CANCEL aborts a frame on the lane, is dropped as ODROP_SPEC, and a
       later one is decided without the frame
   * - CLOSE and an order packet still open
     - the FIN waits until the packet's last beat is committed or dropped
   * - an RST, ABORT or retry limit and an order packet still open
     - the packet is dropped at its last beat and reported
   * - OPEN and an undrained CLOSED or RESET event
     - the OPEN is refused with SLVERR
   * - an ACK and a timer expiry of the same session
     - the ACK is applied first, the expiry sees its result
   * - ARM and an ACK or window update of the same session
     - the ARM sees the update as `Arm checks`_ gives
   * - ARM and an RTO expiry of the same session that starts a
       retransmission, with ``tick_i`` high in cycle ``n``
     - an ARM taken in cycle ``n`` or later is refused with
       REFUSE_RETRANSMIT until the retransmission ends, and one taken in
       ``n - 1`` or earlier is decided without it
   * - an RTO expiry of a session, with ``tick_i`` high in cycle ``n``, and
       the commit point ``p`` of the session's speculative frame
     - with ``n <= p`` the go-back resends only the segments sent before the
       frame, and the next expiry resends the frame if it is still
       unacknowledged. With ``n >= p + 1`` the go-back resends the frame as
       well. A go-back that waits behind the go-back of another session takes
       the segments outstanding when it starts, so it can include the frame
       with ``n <= p``
   * - a register read and a write of the same register
     - the order is free, as `Register port`_ gives
   * - two events of different units of the same code and session
     - merged into one pending event

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - commit to /S/, port reserved
     - at most 2 cycles
   * - bind to its bytes on the wire
     - at most 2 cycles
   * - cancel honored
     - up to the cycle before the last payload word is on the lane
   * - commit to /S/ on a busy port
     - at most the longest configured frame in words (/S/ word through /T/
       word) plus 3 cycles
   * - last FCS byte of an ACK on ``xgmii_rxd_i`` to the updated window in
       the scheduler's request register
     - at most 6 cycles
