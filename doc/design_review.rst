Design review
=============

The plan of the block was reviewed twice before design work, by readers who
had only the requirements and the plan, and the first landed RTL was reviewed
as code (see `Code review`_). Each finding below is a failing case that was
worked through the plan or the RTL, with the fix that was made and the test or
run that covers it. Rows marked *open* are in the known-issues list of the
README.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - An arm for a session lands while an ordinary packet of that session is
       half written into its bank. The speculative capture overwrites the
       packet, whose record then points at wrong bytes.
     - data corruption
     - A per-session ingress-open bit is set at the first beat and cleared at
       the last, and is read in the arm check stage together with the
       first-beat claim of the same cycle. The packet wins a tie.
     - ``top/arm_during_packet``, ``top/arm_refusals``, ``unit/spec``
       refuse, ``unit/host`` ingress (ODROP_SPEC)
   * - DR-2
     - A session's only order ends and the next decision still sees the old
       eligibility, so the same record is sent twice.
     - data corruption
     - A per-session in-flight bit is set at grant and masks the session until
       its send note is visible in the request registers.
     - ``unit/tx`` random and back_to_back (no grant while in flight),
       ``top/single_order_sent_once``
   * - DR-3
     - Holding ``tready`` for one session's packet blocks every other session.
     - hang
     - Each packet is decided at its first beat and drained and dropped whole
       when it cannot be taken.
     - ``unit/host`` ingress, ``top/order_path_never_blocked``,
       ``top/order_drops``
   * - DR-4
     - Recording the current ``rcv_nxt`` as ``ack_sent`` when a frame staged
       earlier goes out cancels a pure ACK that is still owed.
     - requirement missed
     - ``ack_sent`` records the ACK the frame carried.
     - ``unit/tcp_state`` dr4, ``top/ack_covers_data_during_send``
   * - DR-5
     - CLOSE while a frame is armed with its reservation lapsed lets the FIN
       take the sequence number the order then also uses.
     - data corruption
     - An armed or in-flight speculative frame counts as unsent data for the
       FIN, CLOSE disarms an armed frame, and an arm is refused while CLOSE is
       pending.
     - ``top/close_with_armed_frame``, ``top/arm_refusals``
       (REFUSE_CLOSE_PEND), ``unit/tcp_state`` spec_hooks
   * - DR-6
     - A window probe answered with ``ack == snd_una`` and a new window never
       reopens a zero window.
     - hang
     - The window is updated whenever ``snd_una <= ack <= snd_nxt``.
     - ``unit/tcp_state`` probe_dr6, ``top/zero_window_probe_reopens``,
       ``top/probe_answer_at_snd_una``, ``top/peer_lossy_a`` to ``_c``
   * - DR-7
     - An abort or retry limit while a frame is armed leaves it armed, so a
       later commit sends an order in a closed session.
     - invariant broken
     - Every exit from ESTABLISHED disarms or aborts the frame, and a commit
       is refused unless the session is ESTABLISHED in the commit cycle.
     - ``top/kill_with_armed_frame``, ``top/rst_mid_speculation``,
       ``top/retry_limit_while_armed``, ``top/retry_limit_committed_waiting``,
       ``top/retry_limit_on_wire``, ``unit/spec`` disarm, ``unit/tcp_state``
       kills and abort
   * - DR-8
     - A write ending within a line of the free-space limit writes its last
       partial line whole over unacknowledged bytes.
     - invariant broken
     - Free space is counted from a line boundary. The rule is tightened by
       case R-1 below.
     - ``unit/rtx`` partial_ack and random, ``top/room_limit_partial_ack``
   * - DR-9
     - A cancel of a committed frame waiting behind another session's frame
       aborted the frame on the wire instead.
     - data corruption
     - A cancel before /S/ withdraws the grant, and the transmit-register abort
       acts only on the speculative frame.
     - ``top/cancel_behind_other_frame``, ``unit/tx/sched``
       sched_withdraw, ``unit/spec`` cancel
   * - DR-10
     - A session reopened after TIME_WAIT keeps state of the old connection.
     - hang
     - OPEN is accepted only in CLOSED with nothing armed, in flight or open
       at ingress, and reaches every owner of the session's state in one
       cycle.
     - ``unit/rtx`` open, ``unit/host`` registers, ``top/reopen_after_time_wait``,
       ``top/reopen_after_retry_limit``
   * - DR-11
     - With the event consumer stalled, two different histories leave the same
       pending bits.
     - requirement missed
     - Codes drain in life-cycle order and OPEN is refused while CLOSED or
       RESET is undrained.
     - ``unit/host`` events and registers, ``top/event_stall_many_sessions``
   * - DR-12
     - On a busy port the armed /S/ can land later than the longest frame plus
       3 by the old measure.
     - target missed
     - A frame's length is counted in the words it occupies, /S/ word through
       /T/ word.
     - ``top/busy_port_commit`` (194 cycles behind a 191-word frame,
       the limit), ``unit/tx/sched`` sched_busy_bound
   * - DR-13
     - A bind in the word that holds the fixup needed a five-operand sum and
       the word mux in one input cycle.
     - clock missed
     - The fixup is registered from the bind and merged between M1 and M2.
     - ``top/bind_to_wire`` (2 cycles for a field in the fixup's word),
       ``unit/spec`` fixup and late
   * - DR-14
     - The reservation took effect while a granted frame was about to start,
       so a commit waited a whole frame.
     - target missed
     - A frame whose grant is registered counts as on the wire.
     - ``top/reserve_under_load``, ``unit/tx/sched`` sched_armed
   * - DR-15
     - The ACK target was measured to the first scheduling decision that uses
       the new window.
     - minor
     - Measured to the scheduler's request register.
     - ``top/ack_latency`` (5 to 6 cycles measured)
   * - R-1
     - A partial ACK inside the head segment frees bank bytes that a
       retransmission of that whole segment still needs, so a new order
       overwrites them.
     - data corruption
     - Free space is counted from the line holding the first byte of the
       oldest unreclaimed record.
     - ``unit/rtx`` partial_ack (the case above, worked through)
   * - R-2
     - CLOSE during an order packet sends the FIN before the packet's bytes,
       and a reset in mid-packet lets the packet land in a reopened session.
     - data corruption
     - The FIN waits for the ingress-open bit to clear, a kill marks the open
       packet to be dropped at its last beat, and OPEN is refused while the
       bit is set.
     - ``unit/host`` ingress (kill in a stalled packet, OPEN refused until
       it ends), ``unit/tcp_state`` fin_hold
   * - R-3
     - A lost window update leaves a small nonzero window that never takes the
       next segment, and nothing probes it.
     - hang
     - The probe timer runs whenever nothing is outstanding and the next
       segment, or a template refused for window, does not fit.
     - ``unit/rtx`` timers_random for the segment case,
       ``unit/tcp_state`` probe_refused and ``top/probe_after_window_refusal``
       for the template case
   * - R-4
     - A bind refused as too late lets the frame go out with a placeholder
       price or quantity.
     - data corruption
     - A frame whose declared field is unbound when its word leaves the
       builder is aborted and reported.
     - ``top/unbound_field_abort``, ``unit/spec`` late
   * - R-5
     - ``ack_sent`` initialised to a fixed value never catches up with half of
       the peer's initial sequence numbers.
     - hang
     - ``ack_sent`` has a valid flag cleared at OPEN, and the first ACK sent
       loads it unconditionally.
     - ``unit/tcp_state`` case5_isn, ``top/peer_isn_high_single_ack``
   * - R-6
     - Under back-to-back traffic the reservation never finds the port free,
       so every commit waits a frame.
     - target missed
     - Every new non-speculative grant is blocked from the cycle the arm is
       accepted.
     - ``top/reserve_under_load``, ``top/commit_to_start``

Code review
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 28 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C-1
     - The 4-tuple match compared 96 bits of 32 entries, encoded and drove
       the hint in one cycle, and a placed run of ``yl_rx_parse`` missed
       425 MHz by 290 ps.
     - clock missed
     - Each 16-bit half of the tuple is compared in the cycle its word
       arrives and registered, and the lookup only ANDs six vectors.
     - ``make unit_place UNIT=yl_rx_parse`` (+265 ps after global
       placement), ``unit/rx_parse``
   * - C-2
     - 40 to 49 cell levels from the receive event and the send note into
       the per-session registers of ``yl_tcp_state``.
     - clock missed
     - A compare stage reads the session at header time from the early
       header copy, and an apply stage writes at the event, with the bypasses
       in :doc:`tcp_state`.
     - ``top/ack_latency`` (5 to 6 cycles), ``unit/tcp_state``,
       ``make model``. Placement: see the README
   * - C-3
     - A segment that overflowed the egress FIFO after the parser sampled
       its flag was marked bad but acknowledged, so its bytes were lost.
     - data corruption
     - The parser takes a segment only when its whole payload and a record
       fit at header time and reserves them, and leaves out a segment that
       does not fit, unacknowledged.
     - ``unit/rx_parse/egress`` room and room_random,
       ``top/egress_room_stall_*``
   * - C-4
     - After a kill, the scheduler popped one retransmission from a stale
       copy of the offer, so a segment followed the RST.
     - data corruption
     - A kill holds every request of the session but its RST until the next
       OPEN.
     - ``unit/tx/sched`` sched_kill, ``top/rst_after_kill_rto_*``, the top
       assertion ``a_silent_after_rst``
   * - C-5
     - An unacceptable ACK in SYN_SENT got no RST.
     - protocol
     - An RST at the ACK's value is sent and the session stays in SYN_SENT.
     - ``unit/tcp_state`` syn_sent_answer, ``top/syn_sent_bad_ack_rst``
   * - C-6
     - A repeated FIN in TIME_WAIT did not restart the timer.
     - protocol
     - The FIN is acknowledged again and the timer is reloaded.
     - ``unit/tcp_state`` time_wait_fin, ``top/time_wait_repeated_fin``
   * - C-7
     - A probe expiry requested a probe without checking the condition
       again.
     - protocol
     - The expiry is checked again when the event pipeline applies it.
     - ``unit/tcp_state`` probe_recheck, ``top/probe_recheck``
   * - C-8
     - OPEN was accepted while the session's RST was still waiting.
     - protocol
     - OPEN is refused while the session has a control request in CLOSED.
     - ``top/open_refused_rst_pending``
   * - C-9
     - Back-to-back order packets of one session left about 5 idle cycles
       between them.
     - throughput
     - The commit of a packet is bypassed into the first-beat decision of
       the next one of its session.
     - ``unit/host`` ingress_rate (1.000 beats a cycle),
       ``top/order_throughput_*``
   * - C-10
     - The Murphi model of the event pipeline ran past five minutes.
     - run missed
     - The model follows the new pipeline at one session and finishes in
       185 s, and :doc:`model` says what it leaves out.
     - ``make model``
   * - C-11
     - Mutants 18 and 30 of ``yl_rtx_timers`` survived.
     - test gap
     - Both are proved equivalent by eqy at two sessions, 30 under the
       state owner's guarantee for the two cycles after an OPEN.
     - ``make mutant-proofs``, ``make mutants``
   * - C-12
     - The RTO resent a SYN with sequence ISS + 1.
     - protocol
     - The resent SYN carries the ISS.
     - ``top/syn_retransmit_iss``

   * - C-13
     - A FIN sent again at an RTO in FIN_WAIT_1 took ``snd_nxt``, one past
       the first FIN, and moved ``snd_nxt`` beyond the commit tail + 1.
     - protocol
     - A FIN, first or resent, carries the commit tail.
     - ``top/reopen_after_retry_limit``, ``a_inv1_nxt_within_tail``
   * - C-14
     - A new ``RTO_INIT`` reached an open session only after an ACK
       advanced ``snd_una``, because each session kept its own copy.
     - requirement missed
     - The timer starts from ``RTO_INIT`` and ``RTO_MAX`` of the start
       cycle.
     - ``top/rto_register_change``, ``unit/rtx`` timers
   * - C-15
     - A go-back went on resending records that an ACK covered before
       their resend was granted, and held ARMs with ``REFUSE_RETRANSMIT``
       while nothing was outstanding.
     - minor
     - An offer covered by an ACK is withdrawn, a go-back with nothing
       granted then ends, and the scheduler pops a retransmission only
       while its offer is valid. The room still follows the oldest record
       while a go-back is on the wire (see the README).
     - ``top/peer_lossy_a`` to ``_c``, ``unit/tx/sched``
   * - C-16
     - An ARM checked up to 5 cycles after an order packet's last beat was
       refused with ``REFUSE_INGRESS_OPEN``, which the interface did not
       allow. The ingress holds the packet open until its commit is in the
       session state, so that no ARM sees it neither open nor unsent.
     - specification
     - The hold is kept, and :doc:`interface` gives its window.
     - ``top/spec_random_a`` to ``_c``, ``top/arm_during_packet``
   * - C-17
     - A window scale above 14 was sent in the SYN unchanged.
     - protocol
     - The shift is sent and used as 14.
     - ``top/session_window_scale``
   * - C-18
     - With an aging limit of 1, retransmit and data age in turn and
       starve the control class.
     - hang
     - ``AgeLimit`` must be at least 2, and ``yl_tx_sched`` stops
       elaboration below it.
     - ``make formal`` (``tx_sched_wait``)
   * - C-19
     - An ABORT or retry limit whose kill lands in the commit point's cycle
       lets the frame complete uncommitted, and the RST then carries the
       ``snd_nxt`` from before the frame, which the peer drops.
     - protocol
     - A kill in the commit point's cycle no longer stops the commit, so the
       RST carries the sequence after the frame.
     - ``unit/spec`` disarm (kill one cycle before, at and one cycle after
       the commit point), ``top/kill_commit_point_abort``,
       ``top/kill_commit_point_retry_limit``, ``top/rst_commit_point_boundary``
