TCP subset
==========

Each of the 32 sessions is one client connection to the exchange, opened
actively by the engine. The engine keeps the state of every session in flops
in ``yl_tcp_state``, sends segments through the scheduler and keeps every
committed byte in the session's retransmit bank until it is acknowledged.
This page gives the rules a session follows at the level of segments, host
commands and timer expiries, so that you can build a reference model of a
session without reading the RTL. States, event codes, refusal reasons and
command names are those of ``yl_pkg``. Frame formats are given in
:doc:`interface`.

The engine implements the client side of RFC 9293 with the MSS and window
scale options (RFC 7323), the RST and SYN protections of RFC 5961 and the
duplicate ACK definition of RFC 5681. It has no congestion control and no
round-trip estimate. Sequence numbers are 32 bits wide and compared modulo
2^32 (``seq_lt`` and ``seq_le`` in ``yl_pkg``), so every distance between two
live sequence variables must stay below 2^31.

Sequence variables
------------------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Variable
     - Written by
     - Meaning
   * - ``snd_una``
     - event pipeline
     - oldest unacknowledged sequence number
   * - ``snd_nxt``
     - send port
     - next sequence number to be sent for the first time
   * - commit tail
     - commit port
     - sequence number after the last committed byte
   * - ``snd_wnd``, ``snd_wl1``, ``snd_wl2``
     - event pipeline
     - peer window in bytes (already scaled) and the sequence and ACK of the
       segment that last set it
   * - ``rcv_nxt``
     - event pipeline
     - next sequence number expected from the peer
   * - ``ack_sent``, ``ack_sent_valid``
     - send port
     - latest ACK value carried by a frame of this connection, and whether
       any frame has carried one yet
   * - ``ack_now``
     - event pipeline sets, send port clears
     - an immediate ACK is owed (duplicate, challenge or refusal answer)
   * - SYN sent, FIN sent, CLOSE pending
     - send port, send port, host command
     - progress flags of the connection

A committed segment is first sent when ``snd_nxt`` reaches its sequence
number. ``snd_nxt`` moves only when a frame passes its commit point (the
cycle its last payload word is on the transmit lane) and never moves for a
retransmission. With the FIN counted as one byte after the commit tail, the
following order holds in every cycle of a synchronized connection::

   snd_una <= snd_nxt <= commit tail + (FIN sent ? 1 : 0)

OPEN loads every variable of the session in one cycle: ``snd_una`` and
``snd_nxt`` with the ISS, the commit tail with ISS + 1, the flags and
``ack_sent_valid`` with zero, the duplicate ACK count and the backoff count
with zero, and the record ring and bank pointers with their empty values.
Nothing of the previous connection survives an OPEN.

Opening a connection
--------------------

You open a session by writing ``CMD_OPEN`` to its ``SESS_CMD`` register. The
command is accepted only when all of these hold, and otherwise ends with
SLVERR and changes nothing:

* the session is CLOSED,
* no speculative frame of the session is armed or on the wire,
* no frame of the session is in flight, and no RST of the session is still
  waiting to be sent,
* no order packet of the session is open at the ingress,
* no CLOSED or RESET event of the session is still pending in the event
  queue.

An accepted OPEN moves the session to SYN_SENT and requests a SYN. The SYN
carries sequence ISS, no ACK flag, the 16-bit ``RCV_WND`` value as its
window, and two options: MSS with the value of ``SESS_MSS``, and window
scale with the engine's shift for the session (a shift above 14 is sent as
14). That shift is the WSCALE field of ``SESS_MSS`` when its WSCALE_EN bit is
set, and the shift of the ``RCV_WND`` register otherwise. The window of a SYN is never scaled (RFC 7323, section 2.2). When the
first SYN passes its commit point, ``snd_nxt`` becomes ISS + 1, the SYN sent
flag is set and the retransmission timer starts. A resent SYN also carries
ISS and moves nothing.

A SYN-ACK is accepted in SYN_SENT when its ACK flag is set and its ACK value
is ISS + 1. The event pipeline then sets:

* ``rcv_nxt`` to the segment's sequence number plus one,
* ``snd_una`` to ISS + 1 and ``snd_wnd`` to the segment's window field,
  unscaled,
* ``snd_wl1`` and ``snd_wl2`` to the segment's sequence and ACK values,
* the peer MSS to the option value, or to 536 when the option is absent
  (RFC 9293, section 3.7.1), and the effective MSS to the smaller of the peer
  MSS and ``SESS_MSS``,
* the peer shift to the option value capped at 14 when the SYN-ACK carried
  a window scale option, and otherwise both shifts to zero (RFC 7323,
  section 2.3).

The session moves to ESTABLISHED, raises EVT_ESTABLISHED and stops the
retransmission timer. Because ``ack_sent_valid`` is still clear, the session
requests a pure ACK at once (see `Sending ACKs`_). From then on, the window
field of every received segment is shifted left by the peer shift, and the
engine's own window field (always the 16-bit ``RCV_WND`` value) is meant to
be read by the peer with the engine's shift. When the SYN-ACK carried no
window scale option, neither side scales.

Payload and FIN on a SYN-ACK are not taken. ``rcv_nxt`` covers only the SYN,
so the peer sends them again after the ACK. A second SYN-ACK that arrives
while the option walker is still busy with the first is dropped as if it
were lost.

Other segments received in SYN_SENT:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Segment
     - Outcome
   * - RST with ACK flag and ACK = ISS + 1
     - accepted, session CLOSED, EVT_RESET
   * - RST otherwise
     - dropped
   * - ACK flag with ACK other than ISS + 1, no RST
     - dropped and answered with an RST whose sequence number is the
       segment's ACK value, no ACK flag (RFC 9293, section 3.10.7.3)
   * - ACK flag with ACK = ISS + 1, no SYN, no RST
     - dropped (a peer in SYN-RECEIVED answers a repeated SYN this way, and
       its own SYN-ACK retransmission follows)
   * - SYN without ACK flag (simultaneous open)
     - dropped
   * - no SYN, no RST, no ACK flag
     - dropped

The RST answer lets a peer that still holds an old connection on the same
4-tuple (and answers the new SYN with a challenge ACK) clear it, after which
the next SYN retransmission opens the connection.

Connection states
-----------------

Only the transitions listed below exist. Every event that is not listed for a
state leaves the state unchanged. "Kill" stands for the actions common to
every exit from a synchronized state to CLOSED: the speculative frame of the
session is disarmed, withdrawn or aborted (see `Speculative frames`_), an
open order packet of the session is dropped at its last beat and reported by
EVT_ORDER_DROPPED with the ``ODROP_STATE`` bit, and every timer of the
session stops.

.. list-table::
   :header-rows: 1
   :widths: 14 24 24 26 12

   * - From
     - Event
     - Condition
     - Action, next state
     - Event code
   * - CLOSED
     - OPEN
     - the OPEN checks above pass
     - load initial values, request SYN, SYN_SENT
     -
   * - SYN_SENT
     - SYN-ACK
     - ACK = ISS + 1
     - take options and window, request ACK, ESTABLISHED
     - EVT_ESTABLISHED
   * - SYN_SENT
     - RST
     - ACK flag and ACK = ISS + 1
     - kill, CLOSED
     - EVT_RESET
   * - SYN_SENT
     - RTO expiry
     - backoff count below ``RETRY_LIMIT``
     - resend SYN, back off
     - EVT_RETRANSMIT
   * - SYN_SENT
     - RTO expiry
     - backoff count equals ``RETRY_LIMIT``
     - kill, no RST, CLOSED
     - EVT_RESET
   * - SYN_SENT
     - ABORT
     -
     - kill, no frame, CLOSED
     - EVT_RESET
   * - ESTABLISHED
     - CLOSE
     -
     - set CLOSE pending, disarm an uncommitted speculative frame
     - EVT_ARM_REFUSED if a frame was disarmed
   * - ESTABLISHED
     - FIN passes its commit point
     - FIN conditions held at grant
     - FIN_WAIT_1
     -
   * - ESTABLISHED
     - FIN received in order
     -
     - ``rcv_nxt`` past FIN, CLOSE_WAIT
     - EVT_PEER_CLOSED
   * - FIN_WAIT_1
     - ACK
     - acknowledges the FIN
     - FIN_WAIT_2
     -
   * - FIN_WAIT_1
     - FIN received in order
     - the same segment acknowledges the FIN
     - ``rcv_nxt`` past FIN, start TIME_WAIT timer, TIME_WAIT
     - EVT_PEER_CLOSED
   * - FIN_WAIT_1
     - FIN received in order
     - the FIN stays unacknowledged
     - ``rcv_nxt`` past FIN, CLOSING
     - EVT_PEER_CLOSED
   * - FIN_WAIT_2
     - FIN received in order
     -
     - ``rcv_nxt`` past FIN, start TIME_WAIT timer, TIME_WAIT
     - EVT_PEER_CLOSED
   * - CLOSING
     - ACK
     - acknowledges the FIN
     - start TIME_WAIT timer, TIME_WAIT
     -
   * - TIME_WAIT
     - FIN received again
     - sequence not ``rcv_nxt`` (normally ``rcv_nxt`` - 1)
     - answer with ACK, restart TIME_WAIT timer
     -
   * - TIME_WAIT
     - TIME_WAIT timer expiry
     -
     - CLOSED
     - EVT_CLOSED
   * - TIME_WAIT
     - ABORT
     -
     - kill, no frame, CLOSED
     - EVT_CLOSED
   * - CLOSE_WAIT
     - CLOSE
     -
     - set CLOSE pending
     -
   * - CLOSE_WAIT
     - FIN passes its commit point
     - FIN conditions held at grant
     - LAST_ACK
     -
   * - LAST_ACK
     - ACK
     - acknowledges the FIN
     - CLOSED
     - EVT_CLOSED
   * - ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2, CLOSING, CLOSE_WAIT, LAST_ACK
     - RST
     - sequence = ``rcv_nxt``
     - kill, CLOSED
     - EVT_RESET
   * - ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2, CLOSING, CLOSE_WAIT, LAST_ACK
     - ABORT
     -
     - kill, send RST, CLOSED
     - EVT_RESET
   * - ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2, CLOSING, CLOSE_WAIT, LAST_ACK
     - RTO expiry
     - backoff count equals ``RETRY_LIMIT``
     - kill, send RST, CLOSED
     - EVT_RESET
   * - any synchronized state
     - RTO expiry
     - backoff count below ``RETRY_LIMIT``
     - go-back retransmission, back off
     - EVT_RETRANSMIT
   * - any synchronized state
     - third duplicate ACK
     -
     - resend the head segment once
     - EVT_RETRANSMIT

A segment acknowledges the FIN when the FIN sent flag is set and its ACK
value equals commit tail + 1, which is then ``snd_nxt``. The state change to
FIN_WAIT_1 or LAST_ACK takes effect for every receive event that reads the
session after the FIN's send note is applied, even while the note's own
injected work is still waiting. An event whose compare falls in the cycle of
the note is applied before the FIN (see `Requests that meet on one
session`_).

CLOSE is accepted only in ESTABLISHED and CLOSE_WAIT. In every other state it
ends with SLVERR and changes nothing, so a SYN_SENT session is closed with
ABORT. ABORT in CLOSED also ends with SLVERR. FIN_WAIT_2 has
no timer, so a peer that never sends its FIN keeps the session there until
you abort it.

Receiving segments
------------------

The parser hands one receive event per matched frame to the event pipeline,
in arrival order, and every decision on a segment is made once, at its end.
A session in CLOSED matches no frame. In a synchronized state the steps below
are applied in order, and the first step that drops the segment ends the
processing. A dropped segment changes no state apart from ``ack_now``, and
its payload, if any, ends with ``tuser`` low.

#. **Verdict.** If any verdict bit (FCS, IPv4 checksum, TCP checksum, egress
   FIFO) is bad, the segment is dropped and ``ack_now`` is set.
#. **RST** (RFC 5961, section 3.2). In TIME_WAIT every RST is dropped
   (RFC 1337, section 3). Otherwise an RST with sequence ``rcv_nxt`` is
   accepted and kills the connection. An RST with another sequence inside the
   receive window (``rcv_nxt`` < seq < ``rcv_nxt`` + receive window) is
   dropped and sets ``ack_now`` (a challenge ACK). Any other RST is dropped
   silently.
#. **SYN** (RFC 5961, section 4.2). A segment with SYN set is dropped and
   sets ``ack_now``, whatever its sequence number. A SYN-ACK retransmitted by
   a peer that missed the engine's ACK is answered this way.
#. **ACK flag.** A segment without the ACK flag is dropped silently.
#. **Sequence.** A segment with payload or FIN is acceptable only when its
   sequence number equals ``rcv_nxt``. A segment with neither is acceptable
   when ``rcv_nxt`` <= seq < ``rcv_nxt`` + receive window. An unacceptable
   segment (out of order, partly old, wholly old or outside the window) is
   dropped and sets ``ack_now``. In TIME_WAIT an unacceptable segment with
   FIN also restarts the TIME_WAIT timer.
#. **ACK value.** If ACK > ``snd_nxt`` the segment is dropped and sets
   ``ack_now`` (RFC 9293, section 3.10.7.4). If ACK < ``snd_una`` the ACK
   value is ignored and processing goes on. Otherwise the ACK rules of the
   next section apply.
#. **Payload.** In ESTABLISHED, FIN_WAIT_1 and FIN_WAIT_2 the payload is
   accepted whole: ``rcv_nxt`` advances by its length and the payload ends
   with ``tuser`` high. In the other states it ends with ``tuser`` low and
   sets ``ack_now``.
#. **FIN.** In ESTABLISHED, FIN_WAIT_1 and FIN_WAIT_2 a FIN advances
   ``rcv_nxt`` by one more and moves the state as the table above gives.
   In the other states the FIN has already been taken and this step does
   nothing.

The receive window is the ``RCV_WND`` value shifted left by the engine's
shift, or unshifted when the SYN-ACK carried no window scale option. The
engine does not check the right edge of the window for payload: a segment at
``rcv_nxt`` is taken whole, and one that does not fit the egress FIFO fails
the egress verdict at step 1.

Because only in-order segments are accepted, every segment that arrives
after a lost one is dropped and answered with a duplicate ACK until the peer
resends the lost one. That is also what the peer's fast retransmit relies on.

ACK rules
---------

The ACK value of a segment that reaches step 6 with
``snd_una`` <= ACK <= ``snd_nxt`` is applied as follows, all against the
values of the same cycle:

* The window is updated when ``snd_wl1`` < seq, or ``snd_wl1`` = seq and
  ``snd_wl2`` <= ACK (RFC 9293, section 3.10.7.4). Then ``snd_wnd`` becomes
  the window field shifted by the peer shift, ``snd_wl1`` the sequence and
  ``snd_wl2`` the ACK value. A pure window update with ACK = ``snd_una``
  therefore reopens a zero window.
* If ACK > ``snd_una``, ``snd_una`` becomes ACK, the duplicate ACK count
  returns to zero, the backoff count returns to zero, and the retransmission
  timer is restarted with ``RTO_INIT``, or stopped when ``snd_una`` reaches
  ``snd_nxt``. Records wholly below the new ``snd_una`` are reclaimed.

An ACK > ``snd_nxt`` is never accepted. A speculative frame moves
``snd_nxt`` only at its commit point, so an ACK that covers a speculative
frame still on the wire is refused, answered with an ACK and its segment
dropped. The new ``snd_nxt`` is seen by events whose compare stage runs
after the send note is applied, which is every event written from the second
cycle after the note's cycle.

A segment is a duplicate ACK (RFC 5681, section 2) when all of these hold:
data is outstanding (``snd_una`` != ``snd_nxt``), it has no payload, SYN and
FIN are clear, ACK = ``snd_una``, and the scaled window field equals
``snd_wnd``. Each duplicate ACK increments the count, which saturates at 3.
When the count reaches 3 the head segment is sent once more, without waiting
for the timer and without touching the timer or the backoff count, and
EVT_RETRANSMIT is raised. Further duplicates do nothing until ``snd_una``
advances or the timer expires, both of which clear the count.

Sending data
------------

Committed segments are sent in sequence order, each whole with the length and
payload sum of its record. A segment is never split or merged. The next unsent
segment (at ``snd_nxt``) may be sent when the session is in ESTABLISHED or
CLOSE_WAIT and its length fits the usable window ``snd_una`` + ``snd_wnd`` -
``snd_nxt``. Every data frame carries the ACK flag and the ``rcv_nxt`` of the
cycle in which the builder takes the frame's descriptor, except a speculative
frame, which carries the ``rcv_nxt`` of its arm.

New data is accepted into the sequence space only in ESTABLISHED with no
CLOSE pending: an order packet is decided at its first beat and an ARM is
checked in the arm pipeline (see :doc:`interface`). Committed data that is
still unsent when the peer's FIN arrives is still sent in CLOSE_WAIT.

The retransmit bank's free space is counted from the start of the 16-byte
line that holds the first byte of the head record, not from ``snd_una``.
A partial ACK leaves the head record in place, and a go-back retransmission
resends it whole from its first byte, so those bytes must not be
overwritten. A record is reclaimed only when it is wholly acknowledged and no
retransmission of it is granted or on the wire.

Sending ACKs
------------

Every frame but the SYN and the RST answer in SYN_SENT carries the ACK flag.
At its commit point the send port updates ``ack_sent`` from the ACK value the
frame actually carried: the first such frame after OPEN loads it
unconditionally and sets ``ack_sent_valid``, and later frames load it only
when their value is later than ``ack_sent``. A speculative frame built before
``rcv_nxt`` moved therefore does not cancel the ACK owed for the newer data.

A synchronized session requests a pure ACK (sequence ``snd_nxt``, ACK
``rcv_nxt``) while any of these holds:

* ``ack_sent_valid`` is clear,
* ``rcv_nxt`` != ``ack_sent``,
* ``ack_now`` is set.

A data, FIN or probe frame that carries the current ``rcv_nxt`` removes the
first two conditions, so ACKs are piggybacked without any clear that could
race with the receive side. The send note of a pure ACK clears ``ack_now``
only for the answers owed when the scheduler took that frame, one cycle after
its decision. An answer raised from the cycle of the take on, while the frame
is built or waits for the port, keeps ``ack_now`` set, so one more pure ACK
follows and an owed answer is never lost. Several answers owed before one take
are sent as that one frame, and several raised after it as one further frame.

While a speculative frame of the session is armed, a pure ACK is sent only
ahead of it, while the frame is not committed and the port is not reserved,
because both carry ``snd_nxt`` as their sequence number. Otherwise the ACK
waits until the frame has passed its commit point or was disarmed.

Closing
-------

CLOSE sets CLOSE pending. The FIN is requested once all of these hold:

* the session is in ESTABLISHED or CLOSE_WAIT with CLOSE pending and no FIN
  sent,
* every committed byte has been sent (``snd_nxt`` = commit tail),
* no speculative frame of the session is armed, committed or on the wire,
* no order packet of the session is open at the ingress,
* no frame of the session is in flight.

CLOSE disarms a speculative frame that is armed and not committed, and raises
EVT_ARM_REFUSED with reason ``REFUSE_CLOSE_PEND``. A committed frame, whether
it still waits for the port or is on the wire, is not touched. The FIN waits
until it has passed its commit point or ended aborted by a CANCEL. An ARM
checked while CLOSE is pending is refused with ``REFUSE_CLOSE_PEND``. An
order packet that started before the CLOSE is committed at its last beat and
sent before the FIN.

The FIN carries FIN and ACK, sequence number commit tail and ACK
``rcv_nxt``. The FIN is not held back by the peer window. At its commit point
``snd_nxt`` becomes commit tail + 1, the FIN sent flag is set, the state
moves as the table gives, and the retransmission timer starts if it is not
running. A retransmitted FIN carries the same sequence number, commit tail,
which is then ``snd_nxt`` - 1.

The peer's FIN is taken only in order, so every byte before it has been
delivered with ``tuser`` high before EVT_PEER_CLOSED is raised.

Resets
------

The engine sends an RST on ABORT and at the retry limit in a synchronized
state, with flags RST and ACK, sequence ``snd_nxt`` and ACK ``rcv_nxt``. It is
sent once and never retransmitted. The session is already CLOSED when the RST
leaves, and OPEN is refused until it has been sent. In SYN_SENT the engine
sends no RST on ABORT or at the retry limit, because the peer holds no
synchronized connection to reset. The only other RST is the answer to a bad
ACK in SYN_SENT described above.

An RST sent while data is outstanding may not match the peer's ``rcv_nxt``
exactly, and a peer that follows RFC 5961 then answers with a challenge ACK.
The engine matches no frame for a CLOSED session, so that ACK is dropped and
the peer keeps its connection. The next OPEN on the same 4-tuple clears it:
the peer answers the SYN with a challenge ACK, the engine answers that with
the SYN_SENT RST, and the retransmitted SYN then opens the connection.

Speculative frames
------------------

A speculative frame takes sequence number commit tail and reaches the
sequence space only at its commit point, where the commit tail and
``snd_nxt`` advance together by the template length. An ARM requires
ESTABLISHED, no CLOSE pending and ``snd_nxt`` = commit tail, so the frame is
always the next segment to be sent. A frame that ends aborted leaves every
sequence variable, record and bank pointer as it was.

A kill acts on the speculative frame of its session as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Frame
     - Outcome
   * - armed, not committed
     - disarmed, EVT_ARM_REFUSED with ``REFUSE_NOT_ESTAB``, a later COMMIT is
       refused with ``REFUSE_NOT_ARMED``
   * - committed, /S/ not yet in the transmit register
     - withdrawn and disarmed, no byte is sent
   * - on the wire, before the cycle of its last payload word
     - aborted with /E/ as a CANCEL would abort it
   * - last payload word on the lane in the kill cycle or earlier
     - completes, and is discarded with the session

In the last case the peer may have taken the order before it sees the RST,
so EVT_RESET does not tell you that the order was lost.

Retransmission and timers
-------------------------

Each session has one timer, used in turn as the retransmission timer, the
probe timer and the TIME_WAIT timer. Timer values are counted in
``tick_i`` pulses. A timer set to N ticks expires on the N-th or the
(N + 1)-th tick after the cycle it was set.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Use
   * - ``RTO_INIT``
     - retransmission timeout with a backoff count of zero, in ticks
   * - ``RTO_MAX``
     - largest timeout after backoff, in ticks
   * - ``RETRY_LIMIT``
     - number of timeout retransmissions before the session is reset
   * - ``TIME_WAIT``
     - length of TIME_WAIT, in ticks

The retransmission timer runs while anything is outstanding
(``snd_una`` != ``snd_nxt``, which includes a sent SYN or FIN). It is set to
``min(RTO_INIT << backoff, RTO_MAX)`` when the first byte, SYN or FIN is sent
with the timer stopped, and restarted with ``RTO_INIT`` when an ACK advances
``snd_una`` (RFC 6298, section 5). A retransmission does not restart it.

When it expires with the backoff count equal to ``RETRY_LIMIT``, the session
is killed as the state table gives. Otherwise the backoff count is
incremented, the timer is set again with the doubled value (capped at
``RTO_MAX``), the duplicate ACK count is cleared, EVT_RETRANSMIT is raised and
a go-back retransmission starts: in SYN_SENT the SYN is sent again, and in a
synchronized state every outstanding segment from the head record up to
``snd_nxt`` is sent again whole, in order, followed by the FIN when it has
been sent and is not yet acknowledged. A segment that an ACK covers wholly
before the go-back reaches it is skipped. A resend that waits to start when
an ACK covers it is withdrawn, unless it starts within two cycles of the
ACK's update of ``snd_una`` (see :doc:`tx`, Recheck). If no resend of the
go-back has started before such a withdrawal, the go-back ends there without
its FIN, because that ACK restarted the timer, and the next expiry resends
whatever is still outstanding. Otherwise the FIN is resent once the go-back
has handed its last segment to the scheduler, skipped it or withdrawn it, and
no retransmission of the session is in progress. A go-back with no segment to
resend, only the FIN, ends at once and does not wait for the walk of another
session. A go-back still waiting behind the walk of another session is not
ended by an ACK that covers what it had outstanding. It starts later and
resends whatever is outstanding then. Once ``snd_una`` = ``snd_nxt``, a
running go-back ends within 3 cycles per remaining record, and the
retransmission is no longer in progress when the last resend that started
has passed its commit point. Retransmissions carry the current ``rcv_nxt``,
are not held back by the peer window and never move ``snd_nxt``. With
``RETRY_LIMIT`` = 0 the first expiry kills the session.

The probe timer runs while nothing is outstanding (``snd_una`` = ``snd_nxt``)
in ESTABLISHED or CLOSE_WAIT and either the next unsent segment is longer
than the usable window, or an ARM of the session has been refused with
``REFUSE_WINDOW`` since ``snd_wnd`` last changed. It is set to ``RTO_INIT``
when that condition starts and doubles after each probe up to ``RTO_MAX``.
Its expiry sends a window probe, a zero-length ACK with sequence
``snd_una`` - 1 and ACK ``rcv_nxt``, which the peer must answer with an ACK
carrying its current window (RFC 9293, section 3.8.6.1). Probes raise no
event, do not count towards the retry limit and continue until the window
opens or you abort the session. The probe timer stops when the condition
ends. An expiry is checked again when the event pipeline applies it, and no
probe is sent unless nothing is outstanding, no FIN is sent, and the usable
window is zero, cannot take the next unsent segment, or has refused an ARM
since ``snd_wnd`` last changed. A peer that answers the probe with the same
window leaves the refusal standing, and probing goes on until the window
changes or you abort the session. A probe request that has
passed this check is sent even if a window update arrives before its frame
starts, because the peer answers a probe with its current window anyway. It
is withdrawn if a segment or the FIN of the session is sent first.

The TIME_WAIT timer is set to the ``TIME_WAIT`` register value on entry to
TIME_WAIT and when a repeated FIN arrives there. Its expiry moves the session
to CLOSED.

Requests that meet on one session
---------------------------------

Receive events of a cycle are applied before host commands, timer expiries
and send notes of the same session that are waiting for a free cycle of the
event pipeline. A receive event enters the pipeline with its header, and a
host command or expiry takes effect after every receive event that entered
before it, so a command that arrives between a header and its event waits
for the event. A CLOSE refuses ARMs with ``REFUSE_CLOSE_PEND``, and disarms
an armed frame or withdraws a committed one, from its command pulse, without
waiting for such an event. Back-to-back events of one session give the same
result as if each had been applied alone, in order.

A send note of a session in the cycle of a receive event of that session, or
in the cycle before it, is applied after the event. The event then sees
``snd_nxt`` and the FIN sent flag as they were before the note. For an event
that came without a header, or whose header was checked too late (see
:doc:`tcp_state`), the two cycles are the event's cycle and the one after
it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Events in one cycle
     - Outcome
   * - accepted RST, ABORT or retry limit, and the commit point of the
       session's speculative frame
     - the frame completes and is discarded with the session, EVT_RESET
   * - accepted RST, ABORT or retry limit, and the last beat of an open order
       packet
     - the packet is dropped and reported with ``ODROP_STATE``, nothing is
       committed
   * - accepted RST, ABORT or retry limit, and COMMIT
     - the COMMIT is refused and the frame is disarmed
   * - ACK and RTO expiry
     - the ACK is applied first, and an expiry whose timer the ACK restarted
       or stopped is discarded
   * - third duplicate ACK and RTO expiry
     - one go-back retransmission, the head segment is sent once, one
       EVT_RETRANSMIT
   * - ACK and probe expiry
     - the ACK is applied first, and the probe is sent only if its condition
       still holds
   * - ACK covering a speculative frame, and that frame's commit point
     - the ACK is refused, answered with an ACK and its segment dropped
   * - ACK covering a frame, and that frame's send note in the cycle before
     - the ACK is refused, answered with an ACK and its segment dropped
   * - peer FIN, and the send note of the engine's FIN in the cycle before
     - the peer FIN is applied first (ESTABLISHED to CLOSE_WAIT), and the
       FIN then moves the session to LAST_ACK
   * - ``CLS_SPEC`` send note without a commit of its frame in its cycle
     - nothing changes
   * - CLOSE and the first or last beat of an order packet
     - the packet is taken and committed, and the FIN follows it
   * - CLOSE and ARM check
     - the ARM is refused with ``REFUSE_CLOSE_PEND``
   * - CLOSE and COMMIT of the armed frame
     - the COMMIT is accepted, and the FIN waits for the frame
   * - CLOSE and the peer's FIN
     - CLOSE_WAIT with CLOSE pending, then LAST_ACK once the FIN is sent
   * - ABORT and an accepted RST
     - the RST is applied first, one EVT_RESET, no RST is sent
   * - retry-limit expiry and an ACK that advances ``snd_una``
     - the ACK is applied first and the session is not reset
   * - repeated FIN and TIME_WAIT expiry
     - the FIN is applied first and restarts the timer
   * - ``ack_now`` set and the send note of a pure ACK
     - ``ack_now`` stays set and another pure ACK is sent
   * - RTO or probe expiry, or an unacceptable ACK in SYN_SENT, after the
       scheduler took the SYN, FIN, probe or RST answer that it raises again
     - that frame is sent once more after the one taken, while it is still
       owed
   * - window update and ARM check
     - the ARM check sees the window published the cycle before

Not supported
-------------

The engine does not implement passive open, simultaneous open, SACK,
timestamps, urgent data, IP fragments (fragments are dropped and counted),
ARP or ICMP. Segments are never split, so a peer whose window never reaches
the length of the next unsent segment stalls the session until you abort it.
The engine keeps no receive buffer of its own and takes no out-of-order
segment. It does not check old ACK values against ``snd_una`` minus the
largest window (RFC 5961, section 5) and does not rate-limit challenge ACKs.
Data and FIN on a SYN-ACK are left for the peer to send again.
