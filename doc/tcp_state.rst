Session state unit
==================

``yl_tcp_state`` keeps the TCP state of all 32 sessions in flops and applies
the rules of :doc:`tcp` to them. It is built from four files:
``yl_tcp_pkg`` (types), ``yl_tcp_check`` (the compares of a receive
event), ``yl_tcp_event`` (the decisions) and ``yl_tcp_state`` (session
registers, fetch and write stages, ports, pending work, published state). Each field has one writer, so
requests that meet on one session in one cycle are settled by which value a
reader sees, not by merging two writes.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Use
   * - ``cfg_i``, ``sess_cfg_i``
     - in
     - receive window and shift, and the ISS, MSS and own window scale of
       each session (``tcp_cfg_t``)
   * - ``cmd_i``
     - in
     - OPEN, CLOSE and ABORT from ``yl_host``
   * - ``rx_hdr_valid_i``, ``rx_hdr_i``
     - in
     - early copy of the next receive event, verdict bits not final
   * - ``rx_evt_valid_i``, ``rx_evt_i``
     - in
     - the receive event with its verdict bits
   * - ``rx_hint_i``
     - in
     - not used, the header carries the session
   * - ``verdict_o``
     - out
     - one verdict per event with payload, in order, in the cycle after the
       event is written
   * - ``ord_commit_i``, ``spec_commit_i``
     - in
     - commit tail updates
   * - ``tx_note_i``
     - in
     - frame passed its commit point
   * - ``tx_take_i``
     - in
     - ordinary frame taken by ``yl_tx_sched``, one cycle after its decision
       and before its descriptor is built
   * - ``tmr_evt_i``
     - in
     - RTO, retry limit, probe and TIME_WAIT expiries from ``yl_rtx``
   * - ``unsent_valid_i``, ``unsent_len_i``, ``spec_busy_i``, ``ing_open_i``
     - in
     - next unsent segment, speculative frame and order packet state
   * - ``rtx_busy_i``
     - in
     - per session, a retransmission is pending, running or on the wire
       (``rtx_busy_o`` of ``yl_rtx``)
   * - ``back_done_i``
     - in
     - per session, a one-cycle pulse from ``yl_rtx`` when a go-back passed
       its last record or ended with no record sent
   * - ``wnd_refusal_i``
     - in
     - an ARM refused with ``REFUSE_WINDOW``, one cycle after its check read
       ``status_o``
   * - ``status_o``
     - out
     - every ``sess_status_t`` field, registered
   * - ``data_req_o``, ``ctl_req_o``, ``ctl_kind_o``
     - out
     - requests towards ``yl_tx_sched``
   * - ``rst_answer_o``, ``rst_seq_o``
     - out
     - the owed RST answers an unacceptable ACK in SYN_SENT, and its
       sequence number (the segment's ACK value)
   * - ``ack_note_o``
     - out
     - ``snd_una`` advanced, third duplicate ACK, or (neither bit set) a
       repeated FIN in TIME_WAIT
   * - ``wnd_refused_o``
     - out
     - per session, an ARM was refused for the window since ``snd_wnd`` last
       changed, registered
   * - ``kill_o``
     - out
     - the session went to CLOSED
   * - ``evt_o``
     - out
     - ESTABLISHED, PEER_CLOSED, CLOSED and RESET, at most one per cycle

Field ownership
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Fields
     - Writer
     - Source
   * - state, CLOSE pending, ``snd_una``, ``snd_wnd``, ``snd_wl1``,
       ``snd_wl2`` (the RST answer's sequence in SYN_SENT), duplicate ACK
       count, ``rcv_nxt``, peer MSS, peer shift, scaling flag, RST answer
       flag
     - event pipeline
     - receive events and injected work
   * - request toggles (RST, SYN, FIN, probe, ``ack_now``)
     - event pipeline
     - raised by events, the FIN toggle also by ``back_done_i``
   * - raised-again bits, one per request toggle
     - event pipeline and take
     - set by a raise, cleared by ``tx_take_i`` of the same kind
   * - ``snd_nxt``, SYN sent, FIN sent, ``ack_sent``, ``ack_sent_valid``,
       done toggles
     - send port
     - ``tx_note_i``, the cycle after the note
   * - commit tail
     - commit port
     - ``ord_commit_i`` and ``spec_commit_i``
   * - usable window ``snd_una + snd_wnd - snd_nxt``
     - derived register
     - event pipeline result or send note
   * - effective MSS
     - derived register
     - smaller of ``SESS_MSS`` and the peer MSS
   * - pending bits
     - pending logic
     - timers, CLOSE, ABORT, FIN notes

OPEN is the only input that reaches every writer at once. In the cycle after
the command every field of the session holds its initial value from the ISS,
and the OPEN wins over an event of the same session in the same cycle.

A control request that two writers must both touch is split into a request
toggle and a done toggle, and it is owed while the two differ. The event
pipeline raises a request by setting its toggle to the inverse of the done
toggle, which leaves a request that is already owed as it is. Every raise
also sets the raised-again bit of its kind, and a take of a control frame of
that kind clears the bit. A raise in the cycle of the take wins over the
clear. The send note of the frame marks done only what was owed at the take.
It copies the request toggle into the done toggle while the raised-again bit
is clear, and the inverse while the bit is set, so a raise after the take
leaves the request owed for one more frame. When a raise and a note of the
same session meet in one cycle, the raise is taken against the done value
after the note. A pure ACK therefore answers every ``ack_now`` reason raised
up to the cycle before its take, and the reasons raised while it is built or
waits for the port give one further pure ACK.

The scheduler must report every control frame on ``tx_take_i`` before its
note, and at most one ordinary frame of a session may be between its take and
its note. A taken frame may also be withdrawn without a note, and the next
take of the session stands in its place. The unit asserts in simulation that
every ``CLS_CTRL`` note was taken. Takes of other classes change nothing.

Event pipeline
--------------

The pipeline takes one event per cycle. An event is either a receive event or
one piece of injected work. Receive events always have the write slot.
Timer expiries, CLOSE, ABORT and FIN send notes only set a pending bit of
their session, and the pending logic injects them in cycles without a
receive event write.

A receive event passes two stages. The fetch stage reads the session's
registers into the fetch register ``fetch_q``. The write stage computes every
subtract and compare the rules need from ``fetch_q``, makes the decisions of
:doc:`tcp` from those results and the verdict bits, and writes the session.
Each stage holds one level of 32-bit adds and compares.

.. list-table::
   :header-rows: 1
   :widths: 15 40 45

   * - Stage
     - Work
     - Reads and writes
   * - Fetch
     - Runs on the header in every cycle from ``rx_hdr_valid_i`` until the
       event arrives, so its result is never older than one cycle. Notes
       where a send note of the same session in this cycle leaves
       ``snd_nxt``.
     - reads the session's fields, ``snd_nxt``, FIN sent and receive window
       limit through a one-hot select, writes ``fetch_q``
   * - Write
     - Computes ``seq - rcv_nxt`` and its window test, ``ack - snd_una``,
       ``snd_nxt - ack``, the ``snd_wnd`` update tests, the ``rcv_nxt``
       sums and the three usable window candidates less the send notes in
       ``yl_tcp_check``, then applies the event in ``yl_tcp_event``.
     - reads ``fetch_q`` and the verdict bits of ``rx_evt_i``, writes the
       event pipeline fields, the request toggles, the usable window and
       the registered outputs
   * - Inject
     - Picks the next injection round-robin over sessions, then applies it
       one cycle later in ``yl_tcp_event``.
     - reads the pending bits, then the session registers through a one-hot
       select, writes the same fields as the write stage

An event is written in the cycle it arrives when the fetch stage ran on its
header in the cycle before. Otherwise (no header, or a header fetched too
late) the event is late: it takes the fetch stage in its own cycle and is
written one cycle later. A late event holds the fetch stage, so an event in
the next cycle is late as well.

Timing structure
~~~~~~~~~~~~~~~~

The inputs of the unit come late in the cycle, so no input selects a session
through a wide multiplexer ahead of an add:

* The header's session is decoded to a one-hot select as it arrives and is
  registered with the header. The fetch stage reads through that select, or
  through the decoded session of a header or late event of the same cycle,
  and registers the fields without any add.
* The write stage computes both outcomes of a receive event from registers,
  one for good verdict bits and one for a dropped segment, and
  ``rx_evt_valid_i`` and the verdict bits only pick between them and enable
  the write.
* Every session compares its own ``ack_sent`` with the ACK of a send note and
  subtracts the note's length from its own usable window, so
  ``tx_note_i`` only selects which session takes the result.
* Injected work reads the session registers in the cycle it is applied,
  through a one-hot select registered at the pick. Work picked in one cycle
  therefore sees a send note of that cycle without a bypass.
* The pick reads the registered pending bits. Only a receive event discards
  pending work in its own cycle, and its session is held from the pick
  anyway. The pick is made twice, with and without the work being retired
  in the cycle, and the retirement selects one of the two at the end.

Bypass rules
~~~~~~~~~~~~

The fetch stage reads the session registers, which hold every write up to
the previous edge. Writes of the cycle of the fetch itself are handled as
follows:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Write in the fetch cycle
     - Handling
   * - a receive event of the same session
     - the result is marked stale and the header is fetched again in the next
       cycle. An event in that next cycle is late
   * - injected work of the same session
     - cannot happen. An injection is held while its session has a header
       waiting, arriving, or a late event, and is not retired
   * - OPEN of the same session
     - the fetch reads the OPEN initial values. An OPEN in the write cycle
       wins and the event writes nothing
   * - send note of the same session
     - counted after the event, together with a note of the write cycle (see
       below). The usable window candidates already take it off
   * - commit
     - none needed, the fetch does not read the commit tail

A send note of the event's session in the fetch cycle or in the write
cycle counts after the event. The event sees ``snd_nxt`` and the FIN sent
flag as they were before such a note, and the written usable window
includes the note. For an event written in its own cycle these are the
cycle before the event and the event's cycle. An ACK is therefore never
checked against a frame that passed its commit point less than two cycles
before, which is the safe side of invariant 4, and a FIN sent in those
cycles does not move the state the event starts from. A FIN note does not
change the state field itself. Its pending bit injects work that writes the
state after the FIN (FIN_WAIT_1 or LAST_ACK).

A picked injection is not retired when a receive event write, a held
session or an OPEN of its session falls on its cycle. Displaced by a write,
it is retried in the next cycle, and otherwise the picker chooses again
among sessions that are not held. An advancing ACK clears the pending RTO
and retry limit bits of its session, because the timer was restarted by that
ACK. A set of those bits in the same cycle loses to the ACK. A repeated FIN
in TIME_WAIT clears the pending TIME_WAIT bit in the cycle it is written and
in the next cycle, because ``yl_rtx`` sees the restart on ``ack_note_o`` one
cycle later and can hand over an expiry in that cycle.

Header contract
~~~~~~~~~~~~~~~

``rx_hdr_valid_i`` must come for the next event at least one cycle before
it, and no header may follow another before its event. A header may come in
the cycle of the previous event. Every field but ``frame_ok``, ``ip_ok``,
``tcp_ok`` and ``egress_ok`` must equal the event's, which the unit asserts.
An event may also come with no header, and it is then late. Two events of
one session in consecutive cycles are not allowed when the first was late,
which the unit asserts.

Receive timing
~~~~~~~~~~~~~~

Count the cycle in which the last FCS byte is on ``xgmii_rxd_i`` as cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Event
   * - 1
     - input register of ``yl_mac_rx``
   * - 2 to 3
     - FCS and TCP checksum folded in ``yl_rx_parse``, header fetched in
       ``yl_tcp_state`` by cycle 3
   * - 4
     - ``rx_evt_i`` valid, write stage compares and writes the session
   * - 5
     - ``status_o`` and ``data_req_o`` show the new window
   * - 6
     - ``data_req`` in the request register of ``yl_tx_sched``

A frame that started in lane 4 and ends in lanes 0 to 3 of a word leaves
``yl_mac_rx`` one cycle earlier (see the MAC latency), so every step from
cycle 2 on is one cycle earlier, the write and its ``ack_now`` raise in
cycle 3 included. A late event moves cycles 5 and 6 to 6 and 7.
``data_req_o`` is one compare of ``unsent_len_i`` against the registered
usable window. The usable window is kept as a signed register. It is
rewritten by the write stage for every receive event and otherwise by a send
note that moves ``snd_nxt``. A data note takes its length off, and the first
SYN note and the first FIN note after OPEN take one off each. Every later
SYN or FIN note leaves both unchanged, whatever its state and sequence
number, and the SYN sent and FIN sent flags tell the two cases apart without
reading the note's sequence number. A negative value means that the peer
shrank its window and no segment fits.

Published state and requests
----------------------------

``status_o`` is taken straight from the session registers. ``data_req_o``
and ``ctl_req_o`` are computed from registers and from the inputs
``unsent_*``, ``spec_busy_i``, ``ing_open_i`` and ``rtx_busy_i``, which are
published state of other units, with one compare each, so a consumer can
register them directly. A send note applied at the end of cycle n is visible
in the requests in cycle n + 1.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Requested while
   * - RST
     - the RST toggle is owed, in any state (raised by ABORT or the retry
       limit in a synchronized state, and by an unacceptable ACK in
       SYN_SENT)
   * - SYN
     - SYN_SENT and the SYN toggle is owed (set by OPEN and by an RTO after the
       SYN went out)
   * - FIN
     - ESTABLISHED or CLOSE_WAIT with CLOSE pending, no FIN sent,
       ``snd_nxt`` = commit tail, ``spec_busy_i`` and ``ing_open_i`` clear, or
       the FIN sent and not acknowledged (FIN_WAIT_1, CLOSING or LAST_ACK)
       with the FIN toggle owed after ``back_done_i`` and ``rtx_busy_i``
       clear. The ACK that covers the FIN withdraws that request
   * - PROBE
     - ESTABLISHED or CLOSE_WAIT, no FIN sent, ``snd_nxt`` = ``snd_una``, and
       the probe toggle is owed
   * - ACK
     - a synchronized state and ``ack_sent_valid`` clear, ``ack_sent`` not
       equal to ``rcv_nxt``, or ``ack_now`` owed

``ctl_kind_o`` gives the first of RST, SYN, FIN, PROBE and ACK that is
requested. The scheduler must place the sequence numbers as :doc:`tcp` gives
them: SYN at the ISS (``snd_una`` in SYN_SENT), FIN at the commit tail,
probe at ``snd_una - 1``, ACK at ``snd_nxt``, and RST at ``snd_nxt``, or at
``rst_seq_o`` without the ACK flag while ``rst_answer_o`` is set. The scheduler sends that answer with
kind ``CTL_RST_ANSWER``, and its send note clears the RST request as a
``CTL_RST`` note does and leaves ``ack_sent`` alone. An answer still owed
when the SYN-ACK is accepted is withdrawn. The unit asserts that a SYN note
of a session that is not CLOSED carries the session's ISS and that a FIN
note sits at ``snd_nxt``, or one below it once the FIN was sent.

An RTO expiry raises no FIN resend itself. ``yl_rtx`` walks the go-back of
the expiry and pulses ``back_done_i`` of the session in the cycle after the
walk passed its last record, or as soon as the go-back finds no sent record.
:doc:`rtx` gives the walks that end without a pulse. The pulse raises the
FIN toggle when the FIN was sent and is not acknowledged, read from the
registers before the edge. A pulse in the cycle of the first FIN's note
therefore raises nothing, a pulse in the cycle of a resent FIN's note leaves
one more resend owed, and an ACK of the FIN written at the same edge
withdraws the raise.

The owed resend is requested only while ``rtx_busy_i`` of the session is
clear, so the FIN follows the last resend of its go-back on the wire. The
request also falls while a fast retransmit or a later go-back of the session
runs. A FIN that the scheduler decided before the fall is withdrawn unless it
starts within two cycles (see :doc:`tx`, Recheck). If it does start, the
later go-back resends its segments after it and raises one more FIN when it
ends.

A probe toggle that is owed is withdrawn at every edge at which the
registered ``snd_nxt`` differs from ``snd_una``, and the PROBE request reads
the same compare, so it falls in the cycle after the note. A probe that passed
its check when its expiry was applied is thus dropped once a segment or the
first FIN of the session is sent, and it does not come back when ``snd_una``
catches up. The state moves to FIN_WAIT_1 or LAST_ACK only when the FIN's
injection is applied, which can wait behind receive events of the session,
so the request also needs the FIN sent flag clear.

In CLOSED the only request that can be raised is RST, so ``ctl_req_o`` of a
CLOSED session is set exactly while its RST waits to be sent. The host must
not issue OPEN while it is set.

A ``CLS_SPEC`` send note counts only in the cycle of a ``spec_commit_i`` of
the same session, so that ``snd_nxt`` and the commit tail move together. A
``CLS_SPEC`` note alone changes nothing, including ``ack_sent``. A FIN is
requested only while ``spec_busy_i`` is clear, so it waits for a speculative
frame to pass its commit point. ``kill_o`` is raised for every exit to
CLOSED (an accepted RST, ABORT, the retry limit, the end of the closing
handshake, TIME_WAIT expiry, CLOSE in SYN_SENT). The move from ESTABLISHED
to CLOSE_WAIT raises no kill, because the session can still send.

A probe expiry checks the probe condition again when it is applied: the
session is in ESTABLISHED or CLOSE_WAIT with nothing outstanding and no FIN
sent, and the usable window is zero or negative, the next unsent segment
does not fit it, or ``wnd_refused_o`` is set. Otherwise the expiry is dropped.

``wnd_refused_o[s]`` is set by ``wnd_refusal_i`` and cleared by OPEN and by
every event that writes a different ``snd_wnd``. A clear wins over a set in
the same cycle. Because the ARM check read the window one cycle before the
refusal arrives, a refusal is dropped when the window of its session changed
in the cycle of that check.

Pipeline model
--------------

The event pipeline is checked cycle by cycle by a Murphi model, described
with its results and the faults it found in :doc:`model`.

Verification
------------

The unit testbench in ``dv/unit/tcp_state`` drives random streams of receive
events (most with a header one or more cycles ahead, some with the next
header in the cycle of the previous event, some without a header), takes
and send notes (each take in the decision cycle, its note 1 to 8 cycles
later), commits, speculative frames, commands and timer expiries on 2 to 32
sessions, and compares every output with a transaction-level reference of
:doc:`tcp`. The reference applies the timing rules of this page: a note in
the cycle before a fresh event counts after it, and a late event's outputs
come one cycle later. A ``back_done_i`` pulse reads the FIN sent flag before
a note of its cycle and the state after a receive event of its cycle. Status,
``data_req_o`` and ``ctl_req_o`` are compared in every cycle of every session
without pending work, and the outputs of a receive event must appear in
exactly the cycle the rules give. Every session is also checked in every
cycle for a PROBE request while ``snd_nxt`` differs from ``snd_una`` or after
the FIN's note, and for a FIN resend request while ``rtx_busy_i`` is set.

Most RTO expiries set ``rtx_busy_i`` for up to 100 cycles, and most of those
go-backs end with ``back_done_i`` in one of the last eight cycles of
``rtx_busy_i`` or in the cycle after it. Half of the other expiries get
``back_done_i`` one to eight cycles later. ``rtx_busy_i`` is also raised now
and then on its own, and ``back_done_i`` comes alone, beside receive events
of sessions whose FIN is not acknowledged, and beside FIN notes. ARMs are
refused for the window on sessions without pending work and are followed by
probe expiries, and most owed probes are left waiting, so that a segment, a
CLOSE or the FIN can overtake them. Every random run
prints how many ``back_done_i`` pulses raised a resend or met the ACK of the
FIN or a FIN note, how many cycles held a resend for ``rtx_busy_i``, and how
many owed probes a FIN note or a segment withdrew.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Case
   * - ``random_*``
     - random traffic on 2, 8 and 32 sessions
   * - ``wrap``
     - ISS and peer ISN just below 2^32
   * - ``rfc5961``
     - RST outside, inside and on the edge of the scaled window, SYN in a
       synchronized state
   * - ``probe_dr6``
     - probe at zero window, answer with ACK = ``snd_una`` and a new window
   * - ``dr4``
     - speculative frame with an older ACK than ``rcv_nxt``
   * - ``case5_isn``
     - peer ISN 0x90000000
   * - ``ack_beyond_nxt``
     - ACK beyond ``snd_nxt`` refused, segment dropped
   * - ``cycle5_timing``
     - window seen in the cycle after the ACK with the header one cycle
       ahead, two cycles after an event without a header, four events of
       one session each with its header in the cycle of the previous event,
       a header 40 cycles ahead with a send note in between
   * - ``fin_hold``
     - CLOSE with an order packet open, FIN after the data
   * - ``abort``
     - ABORT sends one RST
   * - ``syn_sent_answer``
     - unacceptable ACK and SYN-ACK in SYN_SENT answered by an RST at the ACK
       value, the session stays in SYN_SENT, an RST with a wrong ACK and an
       ACK of the SYN alone dropped, the answer withdrawn by the SYN-ACK, an
       answer still owed after ABORT keeps ``ctl_req_o`` set in CLOSED, and
       a ``CTL_RST_ANSWER`` note at ``rst_seq_o`` clears it
   * - ``time_wait_fin``
     - repeated FIN in TIME_WAIT acknowledged again with a TIME_WAIT restart
       on ``ack_note_o``, a TIME_WAIT expiry in the write cycle of a repeated
       FIN and one cycle after it dropped, a later expiry closing the session
   * - ``probe_recheck``
     - probe expiry with an open window, with a fitting segment, with data
       outstanding, at zero window with data waiting, after the window
       reopened
   * - ``probe_refused``
     - probe expiry with an open window before and after a window refusal,
       an answer with the same window keeps the refusal and a new window
       clears it, a refusal one cycle before, in, and one and two cycles after
       the cycle a window change is applied, OPEN clears it
   * - ``spec_hooks``
     - ``CLS_SPEC`` note without a commit ignored, ACK of a speculative frame
       before its commit point refused, FIN held by ``spec_busy_i``, note and
       commit together move ``snd_nxt`` and the commit tail, the same ACK
       accepted afterwards
   * - ``note_before_event``
     - data note in the cycle before an ACK that covers it, refused, and
       accepted when sent again
   * - ``kills``
     - ``kill_o`` for an accepted RST, ABORT and the retry limit
   * - ``close_in_syn_sent``, ``syn_retransmit``
     - counterexamples of the pipeline model (see :doc:`model`)
   * - ``syn_note_beside_synack``
     - a repeated SYN note in the cycle in which the SYN-ACK is written
   * - ``ack_after_take``
     - an old copy of a segment answered after the pure ACK for the new data
       was taken, two SYNs after the take of a challenge ACK answered by one
       more ACK, a raise in the cycle of the take, a raise before the take
       answered once
   * - ``control_after_take``
     - an RST answer, a SYN resend, a FIN resend (raised by ``back_done_i``)
       and a probe raised again after one of their kind was taken, each sent
       once more
   * - ``fin_acked``
     - the ACK of the FIN withdraws an owed FIN resend in FIN_WAIT_2 and in
       TIME_WAIT (from CLOSING), a resend taken before that ACK and noted
       after it changes nothing
   * - ``syn_after_data``
     - a SYN note at the ISS once 33 bytes were sent leaves ``snd_nxt`` and
       the usable window, alone and beside an ACK of the data
   * - ``fetch_hazards``
     - two events of one session in consecutive cycles with a data note
       beside the first (the second late and fetched after the note), data
       notes in the fetch and the write cycle, a header in the cycle of an
       OPEN of its session, an RTO expiry with the SYN note in its pick cycle,
       an RTO expiry displaced by another session's event with the FIN note
       in that cycle and no FIN resend until ``back_done_i``, and an ABORT
       between a header and its event
   * - ``fin_resend_after_back_done``
     - no FIN resend from an RTO expiry alone, one after ``back_done_i``, one
       with the pulse beside the ACK of the data and none beside the ACK of
       the FIN, none from a pulse before the first FIN or beside its note,
       one more from a pulse beside a resend's note, one with the pulse zero
       to six cycles after the expiry (across the RTO injection), one in
       LAST_ACK and none once CLOSED
   * - ``fin_resend_held_by_rtx``
     - a go-back that ends while ``rtx_busy_i`` is set, the FIN resend
       requested only once it falls and taken back while it rises again, a
       resend raised after the take of another held the same way, a held
       resend dropped by the ACK of the FIN
   * - ``probe_dropped_by_data``
     - a segment sent while a probe is owed after a window refusal, no probe
       while it is outstanding or after it is acknowledged until a new
       expiry, and a segment noted zero to six cycles after a probe expiry
       (across the probe injection)
   * - ``probe_after_fin_note``
     - a probe owed after a window refusal and the FIN noted while a header
       of the session holds the FIN's injection, no probe from the note on,
       none from a later probe expiry, and none after the next OPEN

