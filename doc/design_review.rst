Design review
=============

The plan of the block was reviewed twice before design work, by readers who
had only the requirements and the plan, and the first landed RTL was reviewed
as code (see `Code review`_). The recheck and withdrawal of decided frames and
the take record were reviewed by a reader who had no part in them, from the
documents with the RTL at hand and without simulation (C-49 to C-51). The
request check at the scheduler's decision was reviewed from the RTL of the
transmit path and its feeders, read in full, with scratch simulations of the
cases found (C-52, C-53). The FIN resend and probe requests were checked
against the go-back walk and the scheduler by reading ``yl_tcp_state``,
``yl_tcp_event``, ``yl_rtx_timers`` and ``yl_tx_sched`` in full, with scratch
top-level simulations of the cases found (C-55 to C-58). Each
finding below is a failing case that was worked through the plan or the RTL,
with the fix that was made and the test or run that covers it. Rows marked
*open* are in the known-issues list of the README.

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
       while its offer is valid. The room during a go-back is C-20.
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
   * - C-20
     - While a go-back of a session was on the wire, reclaim stopped, so an
       ACK that covered resent records freed no room and an order sent after
       it was dropped with ``ODROP_ROOM``.
     - throughput
     - Reclaim runs during a go-back. It holds only the records the running
       walk has not passed and a record whose resend is granted or on the
       wire, until that frame's note.
     - ``unit/rtx`` goback_room, ``top/order_room_during_go_back``
   * - C-21
     - The rules for a kill against ``tick_i`` and a received RST, a COMMIT
       at the reservation lapse, a CANCEL in a kill cycle and the RTO tick
       against the commit point were read off the RTL, and no test placed
       requests on their boundaries.
     - test gap
     - Each rule has a top-level test with the requests on the boundary the
       interface gives and one cycle either side, written from
       :doc:`interface` alone.
     - ``top/kill_commit_point_abort``, ``top/kill_commit_point_retry_limit``,
       ``top/rst_commit_point_boundary``, ``top/commit_at_reservation_lapse``,
       ``top/cancel_in_kill_cycle``, ``top/rto_tick_commit_point``
   * - C-22
     - The per-session waiting bound of :doc:`tx` counted every decision in
       which a request was eligible. A bounded search found session 0's new
       data losing 10 decisions against a bound of 9, because its own
       retransmissions outrank it and mask it while the other session is
       served, and the count grows by one a round.
     - specification
     - The bound is stated over consecutive eligible decisions, restarting
       when the session's own frame masks the request, and proved so,
       unbounded, by k-induction at two and three sessions with the pure-ACK
       release free. The simulation assertions count the same way.
     - ``make formal`` (``tx_sched_wait``, ``tx_sched_wait3``), the wait
       assertions of ``yl_toe``
   * - C-23
     - Mutant 39 of ``yl_spec_late`` survived, because its loop could write
       past its array and the language drops such a write.
     - test gap
     - Every array of ``yl_spec_late`` is written whole or with
       ``foreach``, so no index can leave its array. Row 39's line is gone
       and the unit's rows run in ``make mutants``.
     - ``make mutants``
   * - C-24
     - The random speculative test favoured an unreached corner case only
       after round 40, so a new seed could miss one.
     - test gap
     - Three rounds in four aim at a required case not yet reached, and the
       test fails when a case is first reached after round 60. It runs on
       five seeds.
     - ``top/spec_random_a`` to ``_e``
   * - C-25
     - An ARM checked in the two cycles after a fast retransmission ended
       was refused with ``REFUSE_ROOM`` although every record of its session
       was acknowledged, because the resent record is reclaimed only after
       its frame. The interface did not say so, and the model expected
       acceptance.
     - specification
     - :doc:`interface` states when room held by a resend is freed, and the
       model allows that refusal.
     - ``top/spec_random_e``
   * - C-26
     - The minimum port delays of 0 were taken from the ideal clock, while
       the unit's flops see the clock tree, so 2,136 input paths of
       ``yl_spec_late`` missed hold by up to 217 ps after clock tree
       synthesis and the repair ran out of buffers.
     - clock missed
     - The port budget is referenced to a virtual clock ``clk_io`` with
       150 ps of source latency, and ``clk_i`` carries the same as ideal
       latency until the tree is built.
     - ``make pnr`` (``yl_spec_late`` meets hold after clock tree synthesis,
       see :doc:`synthesis`)
   * - C-27
     - Every unit took the whole per-session configuration and state
       arrays, 214 and 185 bits a session, of which most units read a few
       fields, so thousands of unused pins crossed each unit edge.
     - wiring
     - Each unit takes a view struct of ``yl_pkg`` with only the fields it
       reads, built at the top.
     - ``make lint``, ``make elab``, every unit and top test
   * - C-28
     - Header helpers, the IPv4 and TCP offsets, the ones' complement add and
       fold, and the window scale cap each had two or three copies, and the
       window refusal report reused the kill type.
     - maintenance
     - One copy each in ``yl_spec_pkg`` and ``yl_pkg``, and the refusal
       report has its own type.
     - ``unit/spec``, ``unit/tx``, ``unit/tcp_state``, top tests
   * - C-29
     - ``yl_rtx_timers`` computed the backed-off RTO of all 32 sessions every
       cycle and used it only when a timer started.
     - area
     - The start value is computed once, for the session that starts.
     - ``unit/rtx`` timers, ``top/rto_backoff``,
       ``top/rto_register_change``
   * - C-30
     - The requirements name an RTO timer wheel, and the RTL keeps one
       countdown per session advanced by ``tick_i``, which no document said.
     - specification
     - :doc:`rtx` states the choice, its reason and its cell cost.
     - ``unit/rtx`` timers
   * - C-31
     - ``yl_tcp_state`` missed setup at WC after global placement by up to
       739 ps, because ``rx_evt_valid_i`` and ``tx_note_i`` selected a
       session through 32-way multiplexers and their buffer trees ahead of a
       compare or a four-operand sum in the same cycle.
     - clock missed
     - The header's session is registered one-hot and the fetch stage reads
       the session into a register with no arithmetic. The compares run in
       the write cycle from that register, and each session compares its own
       ``ack_sent`` and subtracts its own usable window on a send note.
     - ``make unit_place UNIT=yl_tcp_state`` (+84.0 ps), ``unit/tcp_state``
       fetch_hazards, ``top/ack_latency``, ``make formal`` (``tcp_seq``,
       ``tcp_ack``)
   * - C-32
     - The top model allowed an ARM to be refused with ``REFUSE_ROOM`` up to
       4 cycles after a resend's frame ended, while :doc:`interface` gives 2
       check cycles.
     - test gap
     - The model allows exactly the interface's window.
     - ``top/room_after_fast_retransmit``, ``top/spec_random_a`` to ``_e``
   * - C-33
     - The kill tests at the commit point placed the kill from a latency
       measured on other frames, so a drift of that latency would have gone
       unnoticed on the frames it does not cut.
     - test gap
     - Each run shows where its kill landed, by the abort word of a cut
       frame or by an ARM of the session checked after the commit point.
     - ``top/kill_commit_point_abort``, ``top/kill_commit_point_retry_limit``
   * - C-34
     - No top test sent back-to-back ACKs of one session, or an ACK meeting
       the session's own frame, an order, an ABORT or a scaled window across
       2\ :sup:`32`, which are the cases a re-pipelined state unit can break.
     - test gap
     - Seven top tests written from :doc:`interface` and :doc:`tcp`.
     - ``top/ack_b2b_window``, ``top/ack_b2b_duplicates``,
       ``top/ack_b2b_out_of_order``, ``top/ack_during_send``,
       ``top/ack_meets_requests``, ``top/ack_window_wrap_scale``,
       ``top/room_after_fast_retransmit``
   * - C-35
     - Some RTL files had no mutant row, the rows of ``yl_rst_sync`` and
       ``yl_toe`` were not run, and mutant 58 survived without a proof.
     - test gap
     - ``make mutants`` fails when a file with logic has fewer than two
       enabled rows or lacks a control row it could have. A row may name one
       top test. Mutants 58 and 71 are proved equivalent by eqy.
     - ``make mutants``
   * - C-36
     - Mutant 54, which holds the block in reset, was caught only by the
       400,000-cycle watchdog, because the AXI4-Lite master waited for a
       handshake without limit, and that run is longer than a row's time
       limit.
     - test gap
     - The master stops the test when a handshake waits past 20,000 cycles.
     - ``make mutants`` (row 54), every testbench that uses the master
   * - C-37
     - CI ran out of disk with 15 GB of mutant copies, and an eqy proof that
       timed out left its solvers running.
     - CI
     - Each copy and proof folder is deleted once its log is written, a
       time-out kills the whole process group, and proofs have their own
       time limit.
     - ``.ci/run``
   * - C-38
     - ``yl_rtx_timers`` stated the timer start condition twice, once for the
       start value and once in the branch that loads it.
     - maintenance
     - The step of each session is decoded once and both read it.
     - ``unit/rtx``, mutants 18, 30, 62 and 63
   * - C-39
     - ``a_inv1_spec_with_commit`` still let a speculative send note pass
       without a commit in a CLOSED session, which no kill needs since a kill
       at the commit point commits the frame.
     - assertion gap
     - The assertion asks for the session's commit with the same sequence
       number in every case. A planted fault in a scratch copy trips it.
     - ``top/kill_commit_point_abort`` and the other kill tests
   * - C-40
     - A SYN-ACK applied between the control pick and the descriptor build
       leaves a SYN decided for an ESTABLISHED session, built with
       ``snd_una`` = ISS + 1. Its note moves ``snd_nxt`` past the commit tail,
       and every later segment is one byte ahead of the peer.
     - protocol violation
     - A SYN takes its sequence from the configured ISS, only the first SYN
       since OPEN moves ``snd_nxt``, and a decided SYN no longer owed is
       withdrawn before its start.
     - ``top/syn_ack_at_rto_tick``, ``unit/tx/sched`` ``sched_recheck``,
       ``unit/tcp_state`` ``syn_after_data``, ``tcp_seq``
   * - C-41
     - The note of a pure ACK copied the request toggle of its own cycle into
       the done toggle, so an answer raised after the frame was taken (a
       duplicate ACK, a challenge ACK) was cleared without a frame.
     - protocol violation
     - The scheduler reports each take, and the state unit keeps a per-kind
       bit for requests raised from the take on, which stay owed after the
       note.
     - ``top/answers_while_ack_waits``, ``unit/tcp_state``
       ``ack_after_take`` and ``control_after_take``
   * - C-42
     - A pure ACK decided while its session is armed but not reserved reaches
       the prep slot after the speculative frame has started, and follows it
       with the sequence number from before the commit point. With the COMMIT
       one cycle after the speculative start, a decision also picks the
       session while its frame is in flight.
     - protocol violation
     - A frame of a session whose speculative frame started after the
       decision is withdrawn, and a pick of the session whose speculative
       frame started in the cycle before is dropped at the decision.
     - ``top/pure_ack_around_commit``, ``unit/tx/sched`` ``sched_recheck``,
       ``tx_sched``
   * - C-43
     - A data segment decided before the peer closed its window waits in the
       prep slot through another session's reservation and is sent at the
       lapse into the closed window.
     - protocol violation
     - A decided data frame is withdrawn when its session's data request
       falls.
     - ``top/window_closed_in_reservation``, ``unit/tx/sched``
       ``sched_recheck``
   * - C-44
     - A FIN resend requested at an RTO expiry stays owed in FIN_WAIT_2 and
       TIME_WAIT and is sent after its ACK.
     - protocol violation
     - A FIN resend is owed only while the FIN is unacknowledged, the ACK of
       the FIN withdraws the request, and a decided FIN no longer owed is
       withdrawn.
     - ``top/fin_acked_during_go_back``, ``unit/tcp_state`` ``fin_acked``
   * - C-45
     - A resend held in the prep slot through a reservation is sent although
       an ACK covered it wholly, and a withdrawal without a note would have
       left ``rtx_busy`` set.
     - spec mismatch
     - A covered resend is withdrawn and reported on ``rtx_withdrawn``, which
       the retransmit unit treats as the resend's note, and a go-back whose
       resends were all withdrawn ends.
     - ``top/covered_resend_in_reservation``, ``unit/tx``, ``unit/rtx``,
       ``tx_sched``
   * - C-46
     - ``make pnr`` took five of the seventeen units by default and passed a
       partial run.
     - sign-off gap
     - It takes every unit, the two over 60,000 cells at 8 sessions, and
       fails a partial run or a missing report.
     - ``make pnr``
   * - C-47
     - ``make elab`` could not fail on an undriven variable, because the
       front end reads one as an x constant, which the zero fill removed.
     - check gap
     - slang and Verilator, with ``SYNTHESIS`` defined, fail on a variable,
       net or bit that synthesis leaves undriven.
     - ``make elab``
   * - C-48
     - The TCP analysis flags of tshark were printed and never failed a
       test.
     - check gap
     - The merged capture of both directions fails on any flag that the test
       does not list with a reason, and tests with a lossless peer list none.
     - ``make test`` (post check of every top-level test)
   * - C-49
     - In SYN_SENT, a second unacceptable ACK whose event is applied in the
       cycle of the RST answer's decision or the cycle before is merged into
       that answer, which carries the first ACK's value, so the second gets
       no RST of its own.
     - protocol violation, low
     - *open*. The answer's sequence number is registered at the pick, two
       cycles before the take that clears the repeated request.
     - none
   * - C-50
     - The interface guide ended REFUSE_RETRANSMIT only when the last segment
       of the retransmission had been sent, while a go-back whose resends are
       all withdrawn under an ACK ends with nothing sent.
     - spec mismatch
     - The refusal table states the withdrawal.
     - ``top/covered_resend_in_reservation`` (ARM after the withdrawal)
   * - C-51
     - The scheduler proof never lowers a control or data request except at
       its note, so the withdrawal of a SYN, FIN or probe no longer requested
       and of data whose request fell is not explored formally.
     - test gap
     - *open*. Those withdrawals, the withdrawal of a pure ACK and the check
       of a pick's request at the decision are covered in simulation only.
     - ``unit/tx/sched`` ``sched_recheck`` and ``sched_pick_fall``,
       ``top/syn_ack_at_rto_tick``, ``top/fin_acked_during_go_back``,
       ``top/window_closed_in_reservation``
   * - C-52
     - A control request that falls between the scheduler's pick and its
       decision leaves as a pure ACK that nothing owes, because the kind of
       a session that owes nothing reads as ``CTL_ACK``. The FIN resend whose
       ACK arrives in the two cycles before its decision is one such case,
       and a peer with data outstanding counts the frame as a duplicate ACK.
       A decided pure ACK also left after its session had closed.
     - protocol violation, low
     - The decision takes a control or data pick only while its request is
       still high, and the recheck withdraws a decided pure ACK once its
       session requests no control frame.
     - ``top/fin_acked_at_decision``, ``top/no_ack_after_close``,
       ``top/fin_acked_during_go_back`` (TIME_WAIT ends before the ACK
       starts), ``unit/tx/sched`` ``sched_pick_fall``
   * - C-53
     - A probe timer expiry applied before the note of the session's FIN
       keeps the probe requested while a receive event of the session holds
       the FIN's injection back, because the probe request reads the state,
       which becomes FIN_WAIT_1 only with that injection. A probe then
       follows the FIN.
     - protocol violation, low
     - The probe request needs the FIN sent flag clear and ``snd_nxt`` =
       ``snd_una`` (see C-56).
     - ``top/no_probe_after_fin``, ``unit/tcp_state``
       ``probe_after_fin_note``
   * - C-54
     - The top-level scoreboard excuses one repeated pure ACK with nothing
       owed for every ACK credit of the session, and the credits left by
       pure ACKs that answer a segment on a busy port never expire, so a
       random test passes with such a frame.
     - check gap
     - *open*.
     - none
   * - C-55
     - The RTO injection raised the FIN resend at once, apart from the
       go-back walk, and the scheduler served it while the go-back waited
       behind another session's walk, between two offers of its own walk, or
       once the control class had aged. The FIN left ahead of the segments,
       and a peer that takes segments in order drops it. An ACK that ended
       the go-back early let the FIN go ahead of a segment still
       outstanding, an ACK that discarded the injection left a go-back
       without its FIN, and a first FIN sent while the go-back waited was
       not resent after it.
     - protocol violation, medium (the close needs another timeout)
     - ``yl_rtx_timers`` reports on ``back_done`` each go-back that reaches
       its last segment, and ``yl_tcp_state`` raises the FIN resend from it
       and holds it while ``rtx_busy`` is high. A go-back with no sent record
       ends at once.
     - ``top/fin_after_go_back``, ``top/fin_after_go_back_random``,
       ``top/fin_after_waiting_go_back``,
       ``top/fin_after_partial_ack_go_back``,
       ``top/fin_not_ahead_after_early_end``,
       ``top/fin_only_resend_not_stalled``, ``unit/tcp_state``
       ``fin_resend_after_back_done`` and ``fin_resend_held_by_rtx``
   * - C-56
     - A probe request that passed its check stayed owed after a data
       segment of the session was sent, so a probe with ``snd_una - 1``
       left while data was outstanding.
     - protocol violation, low
     - An owed probe is withdrawn while ``snd_nxt`` differs from
       ``snd_una``, and the request needs the two equal.
     - ``top/no_probe_with_data_outstanding``, ``unit/tcp_state``
       ``probe_dropped_by_data``
   * - C-57
     - One walk engine serves the go-backs of every session in turn. A
       session whose offered resend is not eligible because a speculative
       frame of the session is armed holds the engine until COMMIT, CANCEL
       or a kill, so the go-backs of every other session wait as long, and
       nothing in the block bounds that wait.
     - bounded latency, medium
     - *open*. A go-back with only the FIN to resend no longer waits.
     - ``top/fin_only_resend_not_stalled`` (the FIN-only case)
   * - C-58
     - With ``RTO_MAX`` shorter than a go-back of the session, the next
       expiry can start a go-back before the FIN of the last one is decided,
       and the FIN resend then waits for that go-back as well, up to the
       retry limit.
     - protocol weakness, low (needs a timeout shorter than a go-back)
     - *open*.
     - none
