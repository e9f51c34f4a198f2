Unit interfaces
===============

The block is built from eight units around the top ``yl_toe``. Types come
from ``yl_pkg`` and register addresses from ``yl_reg_pkg``. Every unit runs on
``clk_i`` and the synchronized reset. Cycle numbers below count the cycle in
which a value is visible at a register output.

Published state
---------------

Per-session state is published as unpacked arrays indexed by session. A
published value reflects an input event of cycle ``n`` from cycle ``n + 1`` on.
Published state is held in flops or computed from flops with at most one add
or compare, so a consumer can register it directly.

.. list-table::
   :header-rows: 1

   * - Signal
     - Producer
     - Meaning
   * - ``status[s]``
     - yl_tcp_state
     - connection state, ``snd_una``, ``snd_nxt``, commit tail, ``rcv_nxt``,
       scaled send window, effective MSS, CLOSE pending
   * - ``data_req[s]``
     - yl_tcp_state
     - session may send its next unsent segment (state allows data, a segment
       is waiting and fits the peer window)
   * - ``ctl_req[s]``, ``ctl_kind[s]``
     - yl_tcp_state
     - session needs a control frame, highest kind first: RST, SYN, FIN,
       window probe, ACK. In CLOSED it is set only while the session's RST
       waits to be sent. A request raised after yl_tx_sched reported a frame
       of its kind on ``tx_take`` stays set after that frame's note. A FIN
       resend is owed after ``back_done`` and waits while ``rtx_busy`` of the
       session is set. A window probe is requested only while ``snd_nxt``
       equals ``snd_una``
   * - ``rst_answer[s]``, ``rst_seq[s]``
     - yl_tcp_state
     - the owed RST answers an unacceptable ACK in SYN_SENT. yl_tx_sched
       sends it as kind ``CTL_RST_ANSWER``, with sequence ``rst_seq`` and
       without the ACK flag
   * - ``unsent_valid[s]``, ``unsent_len[s]``, ``unsent_sum[s]``
     - yl_rtx
     - the oldest committed segment not yet sent, from the record ring
   * - ``bank_free[s]``, ``rec_free[s]``
     - yl_rtx
     - free bytes in the bank and free records in the ring
   * - ``rtx_busy[s]``
     - yl_rtx
     - a retransmission of the session is queued or being sent
   * - ``back_done[s]``
     - yl_rtx
     - registered one-cycle pulse when a go-back of the session passed its
       last record or ended with no record sent. yl_tcp_state then resends a
       FIN that is not yet acknowledged
   * - ``wnd_refused[s]``
     - yl_tcp_state
     - an ARM of the session was refused with ``REFUSE_WINDOW`` since
       ``snd_wnd`` last changed, so yl_rtx probes the window even with no
       data waiting
   * - ``spec_busy[s]``
     - yl_spec_tx
     - a speculative frame of the session is armed or on the wire
   * - ``hdr_valid[s]``
     - yl_spec_tx
     - the session header template has been built since the last OPEN
   * - ``in_flight[s]``
     - yl_tx_sched
     - a frame of the session is granted and its note is not yet visible
   * - ``ing_open[s]``
     - yl_host
     - an order packet of the session has started and not reached its last beat

Each unit takes only the fields of the session configuration and of
``status`` that it reads. The top splits both arrays into the views below
with the view functions of ``yl_pkg``, so the other fields never reach the
unit's ports. The split is wiring and adds no cycle.

.. list-table::
   :header-rows: 1

   * - View
     - Fields
     - Bits a session
     - Reader
   * - ``tcp_cfg_t``
     - ``iss``, ``mss``, ``wscale_en``, ``rcv_wscale``
     - 53
     - yl_tcp_state
   * - ``build_cfg_t``
     - ``mss``, ``wscale_en``, ``rcv_wscale``
     - 21
     - yl_spec_tx
   * - ``hdr_cfg_t``
     - next-hop MAC, VLAN tag and enable, and the 4-tuple as a ``tuple_cfg_t``
     - 161
     - yl_spec_tx (for yl_spec_hdr)
   * - ``tuple_cfg_t``
     - the 4-tuple
     - 96
     - yl_rx_parse and yl_rx_match
   * - ``arm_status_t``
     - every ``status`` field but ``peer_wscale``
     - 181
     - yl_spec_tx and yl_spec_arm
   * - ``sched_status_t``
     - ``snd_una``, ``snd_nxt``, commit tail
     - 96
     - yl_tx_sched
   * - ``rec_status_t``
     - ``snd_una``, commit tail
     - 64
     - yl_rtx_records (through yl_rtx)
   * - ``tmr_status_t``
     - connection state, ``snd_una``, ``snd_nxt``, ``snd_wnd``
     - 100
     - yl_rtx_timers (through yl_rtx)
   * - ``reg_status_t``
     - every ``status`` field but the commit tail
     - 153
     - yl_host_regs (split inside yl_host)
   * - ``ing_status_t``
     - connection state, CLOSE pending, commit tail, effective MSS
     - 53
     - yl_host_ingress (split inside yl_host)

yl_host takes the whole ``status`` array, because its two readers together
need every field and two views would carry the shared ones twice.
yl_tx_sched also takes ``iss`` of every session configuration (32 bits a
session), the sequence number of every SYN it sends.

Commands
--------

``cmd`` is a one-cycle pulse from yl_host. An OPEN is issued only after the
host has checked that the session is CLOSED, that ``spec_busy``, ``in_flight``,
``ing_open`` and ``ctl_req`` are clear, and that no CLOSED or RESET event of
the session is still pending. Every unit loads its initial values for the
session in the cycle after the pulse. CLOSE and ABORT go to yl_tcp_state, which
acts on them through its pending bits.

Receive path
------------

yl_mac_rx passes the frame, destination MAC first, in ``rx_word``. Frame byte 0
is in lane 0 of the word flagged ``sof``. Words follow one a cycle. The word
holding the last FCS byte is flagged ``eof``, its ``keep`` is contiguous from
lane 0, and it carries the verdict bits (``fcs_bad``, ``error``, ``runt``,
``too_long``). The FCS bytes are part of the stream. If the last FCS byte is on
``xgmii_rxd_i`` in cycle 0, the ``eof`` word is at the output of yl_mac_rx in
cycle 3 at the latest.

yl_rx_parse emits one ``rx_evt`` for every frame that matches an open session,
in arrival order. With no event queued, the event of a segment without SYN
options is in cycle 4 at the latest, or in cycle 5 for a frame cut short so
that its TCP window field ends in its last word. A SYN segment with options may
wait for the option walker, and the events behind it wait too. Payload of a
matched segment is pushed to the egress FIFO in ``pay`` as it arrives,
realigned to lane 0. Its last beat can follow the event by one cycle, so
verdicts are paired with segments by order. A frame that pushed any payload
pushes exactly one beat with ``last`` set and reports ``has_payload``. Frames
that are dropped before the match push nothing and raise one ``rx_drop`` bit.
Every frame raises ``rx_frame``.

Every frame that will raise ``rx_evt_valid`` first raises ``rx_hdr_valid``,
at least one cycle before the event. The header ``rx_hdr`` holds every field
of ``rx_event_t`` in its final value except ``frame_ok``, ``ip_ok``,
``tcp_ok`` and ``egress_ok``. A header is never followed by another header
before its event. yl_tcp_state reads the session state for the header in the cycle before
the event, and compares and writes the session in the event's cycle. An event that
comes too soon for that (without a header, or in the cycle after a header
that met a write of its session) is written one cycle later, and its
``verdict`` and the updated window come one cycle later as well. The rules
are given in :doc:`tcp_state`.

yl_tcp_state answers every event with ``has_payload`` set by one ``verdict``,
in order. Its ``ack_note`` reports an ACK that advanced ``snd_una`` or a third
duplicate ACK, and with both bits clear a repeated FIN in TIME_WAIT, on which
yl_rtx restarts the TIME_WAIT timer. A TIME_WAIT expiry that has already left
yl_rtx when the note arrives is dropped by yl_tcp_state (see :doc:`rtx`).
``verdict.good`` is set only when every verdict bit of the event is set and the segment was accepted in order. The
updated window of an ACK in cycle 4 is in ``status`` and ``data_req`` in cycle
5, and in the scheduler's request register ``data_req_q`` in cycle 6.

Transmit path
-------------

yl_tx_sched chooses the next frame while the current one is on the wire. It
hands the descriptor to yl_spec_tx with ``prep_valid``. yl_spec_tx fetches the
header template and the first payload line, computes the checksums and raises
``prep_done`` once word 0 can be presented. The grant register of the
scheduler then drives ``tx_start`` for one cycle, at most once per frame and
only in a cycle after ``start_ok_next`` was high.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - ``c``
     - ``start_ok_next`` high, the scheduler sets its grant register
   * - ``c + 1``
     - ``tx_start`` high, yl_spec_tx presents frame word 0 (bytes 0 to 7)
   * - ``c + 2``
     - preamble word with /S/ in lane 0 in the transmit register, word 0 in M1
   * - ``c + 2 + k``
     - word ``k`` in the transmit register

From ``tx_start`` on, yl_spec_tx presents one word a cycle until the word
flagged ``last``. The MAC asserts that no word is missing. ``late_merge``
replaces the masked bytes of the word in M1 ahead of the CRC. ``abort``
acts on the transmit register in the next cycle, only while it holds the
speculative frame and before its last word, and in the cycle of
``tx_start_spec`` it withdraws the start (see `Speculative frame`_).
``tx_end`` is raised in the cycle the last word of the frame is in the transmit register (the commit
point), or in the cycle the aborted ending is, with ``aborted`` set.

At the commit point the scheduler issues ``tx_note`` with the class, kind,
session, sequence, length and the ACK the frame carried. yl_tcp_state and
yl_rtx apply it in the next cycle. The scheduler keeps the session's
``in_flight`` bit set until the note is visible in its request register, so a
session is never granted on stale state.

A decided ordinary frame can wait in the prep slot, so the scheduler checks it
again in every cycle until its ``tx_start``, and withdraws it when it is no
longer owed, when the window no longer takes its data, when an ACK covers
the whole of a retransmission, or when the session's
speculative frame has started since the decision (rules in :doc:`tx`). The
register ``prep_withdraw`` makes yl_spec_tx drop the frame as it drops a frame
of the armed session (see `Speculative frame`_). ``tx_take`` reports the
decided frame in the cycle after the decision. Each frame reported there is
either noted on ``tx_note`` or withdrawn without a note, and the session's
next ``tx_take`` replaces a withdrawn one.

A retransmission is also withdrawn when ``snd_una`` covers all of it. It is no
request that stays owed, so yl_tx_sched reports it to yl_rtx on
``rtx_withdrawn`` and ``rtx_withdrawn_session`` for one cycle, after the slot
is freed. yl_rtx treats the report as the note of that resend for
``rtx_busy`` and the hold on reclaim, and ends a go-back that has sent
nothing yet. yl_tcp_state takes no part, because a withdrawn frame carried
nothing to the peer.

Speculative frame
-----------------

yl_spec_tx decides every strategy request in order. For an ARM in request
cycle ``r`` the arm checks read ``status``, ``ing_open``, ``ing_claim``,
``rtx_busy``, ``unsent_valid``, ``bank_free`` and ``rec_free`` in the check
cycle ``r + 1``. An accepted ARM sets ``spec_busy[s]`` and
``spec_sched.reserve`` from ``r + 2``, both registered. yl_host drops an order
packet whose first beat is decided in a cycle in which ``spec_busy`` of its
session is high or was high in the cycle before, and ``ing_claim`` is valid in
the cycle a first beat is decided, so an ARM and a packet never both win one
session.

.. list-table::
   :header-rows: 1

   * - Field of ``spec_sched``
     - Meaning
   * - ``armed``
     - a frame is staged and has not started, from ``r + 2``
   * - ``reserve``
     - the scheduler sets its grant register for no other frame while it is
       high, so the last other ``tx_start`` can be in ``r + 2``. It falls at
       the speculative ``tx_start``, a cancel, a disarm, or the lapse of the
       reservation limit
   * - ``ack_hold``
     - pure ACKs of the armed session are held back, while the armed frame
       is committed or reserves the port
   * - ``go``
     - the frame may start. High from the COMMIT's request cycle (combinational
       from the strategy request when the frame is staged, from ``r + 3``)
       until the speculative ``tx_start``, and low in a cycle with a cancel or
       disarm
   * - ``session``, ``seq``, ``len``, ``sum``
     - the armed frame's session, sequence (the commit tail at the check),
       payload length and payload sum, stable from ``r + 2`` to the commit
       point

With ``go`` and ``start_ok_next`` high in cycle ``t``, the scheduler sets its
grant register, so ``tx_start`` and ``tx_start_spec`` are high in ``t + 1``.
``go`` has priority over a prepared ordinary frame, which stays prepared.
yl_spec_tx presents word 0 in the cycle of ``tx_start_spec`` and one word a
cycle after it. ``frame_ack`` then holds the ACK staged at the arm.

``mac_abort`` is combinational from the strategy request, so a CANCEL acts in
its own cycle. In the cycle of ``tx_start_spec`` it withdraws the start: the
MAC places no /S/, and raises ``tx_end`` with ``aborted`` set in the next
cycle. From the cycle M2 holds the preamble it aborts the frame as described
in :doc:`mac`. ``late_merge`` carries the fixup bytes (and any late byte) for
the word in M1.

At the commit point (``tx_end`` valid and not aborted for the speculative
frame) the scheduler raises ``tx_note`` with class ``CLS_SPEC`` and the ACK
the frame carried, and yl_spec_tx raises ``spec_commit`` in the same cycle
with the sequence, length and payload sum, unless the session was killed
after the frame could no longer be aborted. A ``CLS_SPEC`` note without a
``spec_commit`` in its cycle changes nothing in any unit. Capture beats on
``cap_wr`` carry the payload as sent, after the late merge, from the first
payload word on, at bank offset ``seq mod 4096`` for the first payload byte.

``kill`` (an exit to CLOSED) and a CLOSE command of the armed session disarm
the frame in yl_spec_tx, which then raises ``strat_disarm_o`` and an
ARM_REFUSED event.

yl_tx_sched decides no frame of the session of ``spec_sched`` from picks made
while ``armed`` is high, and none at all while its speculative frame is in
flight, from the cycle of the speculative ``tx_start`` on. A frame of that session that is
already decided, or decided in the first ``armed`` cycle, is dropped by
yl_spec_build while ``armed`` is high, and withdrawn by yl_tx_sched if it is
still waiting when the speculative frame starts. A dropped frame keeps
``prep_done`` low, finishes its template and bank reads, and frees the prep
slot without a ``tx_start``, and yl_tx_sched then clears the session's
``in_flight`` bit. A pure ACK is exempt from the ``armed`` rule while
``spec_sched.ack_hold`` is low, that is while the armed frame is neither
committed nor reserving the port. It then starts ahead of the armed frame or
is withdrawn at its start.

yl_tx_sched also takes ``kill``. From the kill cycle until the session's next
OPEN it decides no frame of the session but its RST, so nothing of the
session starts after the kill RST (``CTL_RST``). The SYN_SENT answer
(``CTL_RST_ANSWER``) is not a kill, and SYN retransmissions and further
answers can follow it.

Order ingress and commits
-------------------------

yl_host decides each packet at its first beat and writes admitted beats to
yl_rtx through ``ing``, with the bank offset of lane 0 of every beat. The
packet's first byte goes to offset ``commit_tail mod 4096``. At the last beat
yl_host raises ``ord_commit`` with the start sequence, length and ones'
complement payload sum. yl_tcp_state advances the commit tail and yl_rtx pushes
the segment record from that pulse. A speculative frame raises ``spec_commit``
at its commit point in the same way.

The ingress takes one beat a cycle while ``ing_ready`` is high, whatever the
order of sessions, so a packet may start in the cycle after the last beat of
the previous packet of its session. Until the commit of that packet shows in
``status``, ``bank_free`` and ``rec_free``, yl_host decides the next packet
from its own copy of the session's tail and from the bytes and records it has
taken but not yet committed. ``ing_open[s]`` rises in the cycle after
the first beat of a packet is decided and falls in the cycle after the commit
(or the drop) of the last packet of the session that is open, which is the
first cycle in which ``status`` shows the commit. An arm check therefore never
reads a commit tail that is about to move.

Bank access
-----------

yl_rtx owns the 32 banks. A read request on ``bank_rd`` is accepted when
``bank_rd_ready`` is high and its 16-byte line is returned with
``bank_rd_data_valid`` in the next cycle. Speculative capture writes through
``cap_wr`` are never refused. Ingress beats wait on ``ing_ready``.
