Verification
============

The top-level testbench drives ``yl_toe`` through its ports only and checks
every frame, payload beat, event, strategy response and register read against
a transaction-level model of the 32 sessions and of the exchange's TCP peer.
The model is written from :doc:`interface` and :doc:`tcp`, never from the
RTL. Every frame on either 25GMII lane is also written to a pcap file, which
scapy, Python's ``zlib.crc32`` and tshark check again after the simulation.

Testbench structure
-------------------

The testbench is plain SystemVerilog classes, built with Verilator 5.052 and
driven from fixed seeds. Agents sample their ports at the rising edge and
drive with non-blocking assignments, so every check sees the values of the
cycle that has just ended.

The block leaves reset at the third rising edge that samples ``rst_ni`` high,
and the cycle after that edge is the first cycle out of reset. Agents that
care about reset count edges from the last one that samples ``rst_ni`` low
(``RESET_RELEASE_EDGES`` in ``yl_tb_net.svh``). Every master holds a request
until it is taken, so a transfer presented in reset is taken from the first
cycle out of reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/common/yl_tb_if.sv``
     - port bundles (AXI4-Lite, AXI4-Stream, 25GMII, strategy, events, reset
       and tick)
   * - ``dv/common/yl_tb_net.svh``
     - CRC-32, ones' complement sums, sequence compare, the ``yl_frame``
       Ethernet/802.1Q/IPv4/TCP object with its own packer and parser
   * - ``dv/common/yl_tb_axil.svh``
     - AXI4-Lite master: address and data in random order with random delays,
       random B and R backpressure
   * - ``dv/common/yl_tb_stream.svh``
     - order-path master with random valid gaps, received-payload sink and
       event sink with random ``tready``, strategy-port driver
   * - ``dv/common/yl_tb_xgmii.svh``
     - 25GMII receive driver and transmit monitor
   * - ``dv/common/yl_tb_pcap.svh``
     - pcap writer
   * - ``dv/top/tb_toe_model_pkg.sv``
     - per-session model state and peer state
   * - ``dv/top/tb_toe_env_pkg.sv``
     - environment: peer behaviour, engine model, scoreboards, register helpers
   * - ``dv/top/tb_toe_test_pkg.sv``
     - the test class, its helpers and the end-to-end tests
   * - ``dv/top/tb_toe_*_tests.svh``
     - the speculative path, review case, retransmission, lossy peer, reset
       and interface boundary tests, included in the test class
   * - ``dv/top/tb_toe.sv``
     - top module ``tb_toe``: clock, tick every 100 cycles, watchdog, ``yl_toe``
   * - ``dv/scripts/check_pcap.py``, ``dv/top/post_check``
     - capture checks run after a passing simulation

The shared classes in ``dv/common`` are compiled as the package ``yl_tb_pkg``,
so a unit testbench can reuse them by listing ``dv/common/yl_tb_if.sv`` and
``dv/common/yl_tb_pkg.sv`` in its ``files.f``.

Running the tests
-----------------

Every testbench is a folder under ``dv`` with a ``files.f``, a ``top`` file
naming its top module and a ``tests.list`` with one test a line. ``make test``
builds each of them with coverage and runs every row of every ``tests.list``
on its fixed seed, and ``make coverage`` reads the coverage data of those runs
(see `Code coverage`_). Tests that are known to fail are listed in
``dv/known_failures.txt``, and the README gives the results.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Testbench
     - Design under test
     - Tests
   * - ``dv/top``
     - ``yl_toe``
     - `Top-level tests`_
   * - ``dv/unit/mac``
     - ``yl_mac_tx``, ``yl_mac_rx``
     - `MAC testbench`_
   * - ``dv/unit/rx_parse``
     - ``yl_rx_parse``
     - `Receive parser testbenches`_
   * - ``dv/unit/rx_parse/egress``
     - ``yl_rx_parse`` with ``yl_host_egress``
     - `Receive parser testbenches`_
   * - ``dv/unit/tcp_state``
     - ``yl_tcp_state``
     - `Session state testbench`_
   * - ``dv/unit/rtx``
     - ``yl_rtx``
     - `Retransmit buffer testbench`_
   * - ``dv/unit/spec``
     - ``yl_spec_tx``
     - `Frame builder testbench`_
   * - ``dv/unit/tx``
     - ``yl_tx_sched``, ``yl_spec_tx``, ``yl_mac_tx``
     - `Transmit path testbenches`_
   * - ``dv/unit/tx/sched``
     - ``yl_tx_sched``, ``yl_spec_build``, ``yl_mac_tx``
     - `Transmit path testbenches`_
   * - ``dv/unit/host``
     - ``yl_host``
     - `Host testbench`_
   * - ``dv/unit/regs``
     - ``yl_reg_pkg`` and the register header
     - `Register header check`_

You run one testbench, or one test of it, with the project runner::

   python3 dv/run_tests.py top
   python3 dv/run_tests.py top --test ack_latency --seed 7
   python3 dv/run_tests.py unit/rtx --build-dir /tmp/sim --jobs 2

A single test can also be run by hand from the repository root after a build:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Meaning
   * - ``+test=<name>``
     - test to run (default ``e2e_basic``)
   * - ``+seed=<n>``, ``+seed_offset=<n>``
     - seed of every random draw. The offset is added, so that one
       ``tests.list`` can hold several seeds of one test
   * - ``+outdir=<dir>``
     - folder for ``tx.pcap``, ``rx.pcap`` and ``rx_faults.txt``
   * - ``+max_cycles=<n>``
     - watchdog bound (default 400000 cycles)
   * - ``+trace``
     - print every frame, order verdict and peer segment as it is checked
   * - ``+trace_lanes``
     - print every non-idle transmit word

A test prints a line at each phase, its measured figures and its cover
counts. It ends with ``TEST PASSED`` or with ``TEST FAILED:`` and the count
of errors, the distinct errors and a ``$fatal``. The runner then calls
``dv/top/post_check <outdir>``, and the test passes only if that exits 0.

Stimulus
--------

The receive driver appends the FCS with its own CRC-32, places /S/ in lane 0
or lane 4 and keeps the gap at the clause 46 minimum (a deficit idle count
between 0 and 3 on a 4-lane grid), plus a random number of idle groups when a
test asks for them. The transmit side uses the wider eight-lane rule described
under the scoreboards. It can corrupt the FCS, put /E/ in a given byte, leave
a short frame unpadded, or spoil the IPv4 or TCP checksum.

The peer answers the SYN with a SYN-ACK carrying MSS and window-scale
options. Its ISN is random with bit 31 set in half of the openings, or fixed
by a test. It acknowledges in-order data at once, after a random delay, every
second segment (stretched), or not at all until released. It sends payload
from a per-session queue and closes either before or after the engine. To
avoid egress overflow, it keeps the payload sent but not yet seen on
``m_rx`` under 1400 bytes, except in ``rx_b2b``, where the sink never stalls,
and in the ``egress_room_stall`` tests, which run out of room on purpose.

Orders are drawn with random lengths up to the effective MSS. They are queued
only when the model's bank space, less the orders still queued, leaves at
least one effective MSS, so that orders are dropped only in the tests that
aim at the admission limits.

Reference model
---------------

The model keeps, per session, the state of :doc:`tcp` (connection state,
``snd_una``, ``snd_nxt``, commit tail, ``rcv_nxt``, the peer's window edge,
the effective MSS and shift) together with the list of committed segments and
their bytes. A peer segment is applied to the model in the cycle its last FCS
byte is on ``xgmii_rxd_i``, following the receive steps of :doc:`tcp` in
order. An order is decided at its first beat and committed at its last, as in
:doc:`interface`. The exchange peer takes a whole speculative frame of a
session that is being killed like any other frame, and it accepts an RST of
the engine only at its own ``rcv_nxt`` (RFC 5961, section 3.2), so every kill
RST must follow exactly what reached the peer.

The engine's timing is not modelled to the cycle. Where the specification
leaves the cycle free, the model checks a bound instead:

* The ACK field of a frame is never below the previous one and never beyond
  the model's ``rcv_nxt``.
* A pure ACK that repeats the last ACK value must answer a segment that set
  ``ack_now`` (bad verdict, out of order, ACK beyond ``snd_nxt``, SYN,
  in-window RST). A pure ACK granted more than 8 cycles after such a segment
  answers it, and when the test goes quiet every such segment must have been
  followed by a pure ACK.
* A segment is sent again only after ``RTO_INIT - 1`` ticks or after the third
  duplicate ACK.
* A fast retransmit counts as in progress, so an ARM may be refused with
  ``REFUSE_RETRANSMIT``, up to the check cycle of its resend's last payload
  word. An ARM checked in the two cycles after the last such check cycle may
  also be refused with ``REFUSE_ROOM`` for room counted from the resent
  record, because the record is not reclaimed before its resend has left even
  when an ACK covers it. Such a refusal is an error when an earlier ARM of the
  same retransmission, checked more than two cycles before it, was answered
  with a reason ranked after ``REFUSE_RETRANSMIT`` or accepted.
* Every event must match a cause that the model has already seen, with merged
  events counted once each. A code that was pending for more than 64 cycles
  must drain before any later code of the same session, and an ORDER_DROPPED
  counts as pending from the last beat of its packet.

Scoreboards
-----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stream
     - Checks
   * - 25GMII transmit
     - /E/ in every lane up to the third rising edge that samples ``rst_ni``
       high, idle from the next cycle and between frames, /S/ in lane 0,
       preamble and SFD, /T/ followed by idle, no control character inside a
       frame, 64 to 1522 bytes, FCS, a deficit idle count that never leaves
       0 to 7 (so no gap below 5 lanes), an aborted frame ending with the
       complement of its FCS
   * - transmitted frames
     - MAC addresses, 802.1Q tag, every IPv4 field, IPv4 checksum and TCP
       checksum compared with the exact expected value (0x0000, never
       0xFFFF), ports, window field, flags, sequence and ACK against the
       model, SYN options byte by byte, payload against the committed order,
       window and effective MSS limits
   * - ``m_rx``
     - session, bytes, order and ``tkeep`` of every segment, ``tuser`` good
       exactly for in-order accepted segments. A frame that fails a check may
       push nothing or push a segment that ends with ``tuser`` low
   * - events
     - code, session, reason (the OR of merged reasons), count, order within a
       session, no event lost or unexpected
   * - strategy port
     - ``strat_ready_o`` low in reset and high in every cycle out of reset,
       one response per request exactly ``STRAT_RSP_LATENCY`` cycles after
       the cycle it was taken, op, accepted flag and refusal reason
   * - registers
     - AXI4-Lite responses, ``ID``, reset values of ``ROOM`` and ``MSS``,
       session state, ``SND_UNA``, ``SND_NXT``, ``RCV_NXT``, and every counter
       against the frames and drops the test produced
   * - order path
     - a dropped packet is drained with ``tready`` high from its second beat
       to its last

Top-level tests
---------------

Every test below is a row of ``dv/top/tests.list`` of the same name. The
rows ``e2e_random_a`` to ``_c`` run one test on three seeds
(``+seed_offset``), and ``spec_random_a`` to ``_e`` run one test on five.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Test
     - What it checks
     - Figures printed
   * - ``e2e_basic``
     - one session: registers, OPEN, SYN with options, SYN-ACK, the engine's
       ACK, ESTABLISHED, strategy refusals with nothing armed, one order out,
       its ACK back, three peer segments on ``m_rx`` with ``tuser`` high,
       their ACK, CLOSE through TIME_WAIT
     - frame and segment counts
   * - ``e2e_random_a``, ``e2e_random_b``, ``e2e_random_c``
     - 4 to 8 sessions, 300 random steps of orders, peer data and strategy
       requests, backpressure on every stream, random ACK policies, MSS and
       shifts, then closing from either side
     - frame and segment counts
   * - ``ack_latency``
     - 20 window updates under random traffic on three other sessions, timed
       from the last FCS byte to the session's bit in ``data_req_q``
     - minimum and maximum latency
   * - ``rx_b2b``
     - 256 minimum-size pure ACKs and 1 to 6 byte segments at the minimum gap,
       all counted and delivered
     - cycles per frame
   * - ``tx_b2b``
     - 120 orders on 8 sessions kept queued, no idle lane beyond the gap rule
       while another session has a segment waiting
     - gaps measured, idle lanes beyond the minimum, gaps too long
   * - ``bad_frames``
     - three each of bad FCS, /E/ inside the frame, runt, bad IPv4 checksum,
       bad TCP checksum, unmatched 4-tuple, UDP, non-IPv4 EtherType and wrong
       destination MAC, between good segments, each counted under its reason
     - frames per fault
   * - ``order_drops``
     - packets for a CLOSED session, over the effective MSS, with a hole in
       ``tkeep`` (in lane 1 of the last beat, or in lane 3 of the beat before
       when the last beat holds fewer than three bytes), and for a session
       whose bank is full, dropped whole and reported while the other session
       keeps sending
     - orders taken and dropped, longest stall
   * - ``single_order_sent_once``
     - 60 lone orders on quiet sessions, each sent exactly once
     - none
   * - ``order_path_never_blocked``
     - 30 packets for a CLOSED session between 30 for an open one at full rate
     - stall cycles
   * - ``ack_covers_data_during_send``
     - 80 peer bytes landing while a full-MSS frame is sent, acknowledged
       within 3000 cycles
     - none
   * - ``zero_window_probe_reopens``
     - zero window from the SYN-ACK, probes answered with a zero window,
       then opened by a probe answer and by an unsolicited window update,
       with no data resent
     - probes, resends
   * - ``reopen_after_time_wait``
     - three connections on one session with new ISS values, the first
       segment at ISS + 1 each time
     - none
   * - ``peer_isn_high_single_ack``
     - peer ISN 0x90000000, exactly one pure ACK in 3000 idle cycles after
       the handshake
     - none
   * - ``sequence_wrap``
     - both sequence spaces cross 2^32 with data in flight
     - none
   * - ``register_access_rules``
     - SLVERR for unmapped, read-only and open-session configuration writes,
       SLVERR with zero data on reads of unmapped addresses, ``CMD`` and the
       template space, reset values of a CLOSED session's ``ROOM`` and
       ``MSS``, command value 0 refused, CLOSE, ABORT and OPEN refused in the
       wrong state, ABORT of an open session sending its RST and RESET, and a
       new connection after it
     - none
   * - ``reset_mid_traffic``
     - reset with frames on both lanes, quiet outputs and /E/ up to the third
       edge with ``rst_ni`` high, an AXI4-Lite read and a strategy request
       presented in the last cycle in reset and taken from the first cycle
       out of it (the strategy request exactly then), counters cleared,
       sessions opened again
     - none

The design-review cases that can be seen at the ports are each reached by a
test named after the behaviour it checks:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - a session granted twice on stale eligibility (DR-2)
     - ``single_order_sent_once``
   * - one session holding the order path (DR-3)
     - ``order_path_never_blocked``, ``order_drops``
   * - ACK owed for data that arrived while a frame was built (DR-4)
     - ``ack_covers_data_during_send``
   * - a window probe answer with ACK equal to ``snd_una`` (DR-6)
     - ``zero_window_probe_reopens``
   * - free space counted from the line of ``snd_una`` (DR-8)
     - ``room_limit_partial_ack``
   * - state of a previous connection after reopening (DR-10)
     - ``reopen_after_time_wait``, ``reopen_after_retry_limit``
   * - events of a reopened session drained out of order (DR-11)
     - ``event_stall_many_sessions``
   * - ACK target measured at the scheduler register (DR-15)
     - ``ack_latency``
   * - ``ack_sent`` with a peer ISN above 2^31
     - ``peer_isn_high_single_ack``

The corner cases named in the requirements are reached by these tests:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Corner case
     - Tests
   * - a cancel in the cycle of the last payload word
     - ``cancel_window``, ``spec_random``
   * - an RTO while the session's speculative frame is on the wire
     - ``rto_during_speculation``
   * - a zero window opening during an arm
     - ``zero_window_during_arm``, ``spec_random``
   * - sequence wrap at 2^32
     - ``sequence_wrap``, ``sequence_wrap_edges``
   * - an RST received in mid-speculation
     - ``rst_mid_speculation``, ``spec_random``

Speculative path tests
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``commit_to_start``
     - commit to /S/ with the port reserved and idle, over random traffic
   * - ``bind_to_wire``
     - every bind at its deadline, fields in the fixup's word, odd offsets
       and odd template lengths
   * - ``cancel_window``
     - cancels from the /S/ to the last payload word, the abort word, FCS
       spilling into the next word
   * - ``busy_port_commit``
     - commit behind the longest untagged frame (DR-12)
   * - ``fixup_zero``
     - fixup results 0x0000 and 0xFFFF and a TCP checksum that computes to
       0x0000
   * - ``arm_refusals``
     - every arm refusal reason in its order, with its ARM_REFUSED event
   * - ``arm_during_packet``
     - an ARM meeting the first beat of an order packet of its session (DR-1)
   * - ``not_armed_requests``
     - BIND, COMMIT and CANCEL with nothing armed, a BIND too late, a BIND
       of an unused field
   * - ``unbound_field_abort``
     - a used field left unbound ends the frame with /E/ and is reported
   * - ``zero_window_during_arm``
     - a window update before, in and after the arm's check cycle
   * - ``rst_mid_speculation``
     - a peer RST while armed, on the wire before the commit point and at it
   * - ``kill_with_armed_frame``
     - ABORT and the retry limit while armed, then a COMMIT (DR-7)
   * - ``close_with_armed_frame``
     - CLOSE while armed with the reservation lapsed (DR-5)
   * - ``cancel_behind_other_frame``
     - a cancel of a committed frame waiting behind another frame (DR-9)
   * - ``reserve_under_load``
     - an arm during back-to-back traffic: no other /S/ after ``r + 3``
       (DR-14)
   * - ``template_write_while_armed``
     - SLVERR for a write to the armed template and to a frame on the wire
   * - ``ack_beyond_spec_frame``
     - an ACK covering a frame before its commit point is refused
       (invariant 4), and the frame's bytes are what a retransmission sends
   * - ``spec_random_a`` to ``spec_random_e``
     - 120 rounds of orders, peer data and speculative frames with random
       binds, commits and cancels. A round may first set up a zero window
       that reopens around the ARM's check cycle, a template whose fixup or
       TCP checksum comes to zero, an order held by a zero window, an ARM
       during an order packet, or a full record ring followed by three
       duplicate ACKs. After the ARM it may send a peer RST or an ABORT (while
       armed, on the wire, or at the commit point), a CLOSE while armed, or an
       order for the armed session. Three rounds in four aim at a required
       case not yet reached, so every case is reached early. The test prints
       how often each required case was reached and the round by which all
       were, and fails when one was not reached within the first 60 rounds

Review case tests
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``egress_room_stall_header``, ``egress_room_stall_payload``,
       ``egress_room_stall_last``
     - the consumer stalled so that room runs out before a segment's header,
       between its header and payload, and on its last word. No ACK ever
       covers a byte not delivered with ``tuser`` high
   * - ``rst_after_kill_rto_same_cycle``, ``rst_after_kill_rto_apart``
     - an RTO expiry and a kill (ABORT or peer RST) swept around each other,
       nothing of the session after its RST
   * - ``syn_sent_bad_ack_rst``
     - an unacceptable ACK in SYN_SENT answered by an RST at the ACK's value
   * - ``syn_retransmit_iss``
     - the SYN resent by the RTO carries the ISS
   * - ``time_wait_repeated_fin``
     - a repeated FIN in TIME_WAIT is acknowledged and restarts the timer
   * - ``probe_recheck``
     - no window probe after a window update that came before the expiry
   * - ``open_refused_rst_pending``
     - OPEN refused while the session's RST waits to be sent
   * - ``order_throughput_same_session``,
       ``order_throughput_alternating``
     - order packets at one beat a cycle
   * - ``probe_after_window_refusal``
     - an ARM refused with REFUSE_WINDOW on an open window starts probes,
       which go on while the peer answers with the same window and stop
       when it changes, and the ARM is then taken

Retransmission and timer tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``rto_during_speculation``
     - the RTO expiry tick placed from 34 cycles before to 24 cycles after the
       last payload word of a speculative frame. The first go-back resends the
       frame exactly when the tick comes after its commit point, and the second
       expiry resends the head segment and the frame once each. The offsets
       and verdicts are printed
   * - ``sequence_wrap_edges``
     - a session opened just below 2^32: an ACK beyond ``snd_nxt`` across the
       wrap refused, the peer window edge across the wrap, a go-back and a
       partial ACK past 2^32, traffic after the wrap
   * - ``retry_limit_while_armed``
     - the retry limit reached while a frame is armed, at ``RETRY_LIMIT`` 1,
       0 and 2 with the reservation held and lapsed: one ``strat_disarm_o``
       pulse between the last resend and the RST, an RST/ACK at ``rcv_nxt``,
       and a later COMMIT, BIND and CANCEL refused with REFUSE_NOT_ARMED
   * - ``reopen_after_retry_limit``
     - six connections on one session: the retry limit behind an acknowledged
       segment, a new ISS with the backoff starting again from ``RTO_INIT``,
       ABORT with the FIN unacknowledged, CLOSE through TIME_WAIT, and the FIN
       resent up to the retry limit with the data acknowledged and not
   * - ``probe_answer_at_snd_una``
     - probes at zero window answered at ``snd_una`` with the same window,
       the probe intervals, an answer that opens the window, and ACKs at
       ``snd_una`` that change the window while data is outstanding
   * - ``room_limit_partial_ack``
     - an order dropped when the room counted from the line of ``snd_una`` is
       8 bytes short of an MSS, an order that ends exactly at the free-space
       limit across the bank wrap, and go-backs that reread every segment
   * - ``lost_rst_after_abort``
     - ABORT in CLOSE_WAIT with data outstanding and the RST lost: one RST and
       RESET, then an OPEN on the same 4-tuple cleared through the peer's
       challenge ACK, and orders on the new connection
   * - ``rto_backoff``
     - ``RTO_INIT`` 2 with ``RTO_MAX`` 6 and 16 and ``RETRY_LIMIT`` 5 and 3:
       the tick of every expiry against the backoff, one RETRANSMIT with
       reason bit 0 per expiry, then the RST and RESET
   * - ``rto_register_change``
     - ``RTO_INIT`` changed from 30 to 2 ticks and back while the session is
       open, with the expiry tick of the next segment checked each time
   * - ``fast_retransmit_once``
     - six duplicate ACKs resend the head segment once, after the third, with
       a RETRANSMIT of reason bit 1, and duplicate ACKs with nothing
       outstanding send nothing
   * - ``session_window_scale``
     - eight sessions with their own window-scale settings (off, on with
       shifts from 0 to 15, a peer without the option): SYN options, the
       ``MSS`` and ``PEER`` registers, the window field of every frame, the
       receive window edges, and a segment longer than the unscaled
       ``RCV_WND`` taken whole
   * - ``retry_limit_committed_waiting``
     - the retry limit reached while a committed speculative frame waits
       behind a frame of another session, at several lead times: the frame
       is withdrawn unsent, the sequence variables are unchanged, and RESET
       and ARM_REFUSED are raised (DR-7)
   * - ``retry_limit_on_wire``
     - the retry limit reached with the speculative frame on the wire, its
       /S/ at several offsets before the expiry tick: the frame ends with /E/
       after the expiry and before its last payload word (DR-7)

Interface boundary tests
~~~~~~~~~~~~~~~~~~~~~~~~

Each of these tests places two requests exactly on a boundary that
:doc:`interface` gives, and one cycle or more either side, and checks the
outcome stated there. A test fails when one of its offsets could not be
placed. In the kill tests a frame that completes must be committed and one
that ends with /E/ must not be, so that the peer accepts the RST (see
`Reference model`_).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``kill_commit_point_abort``
     - the kill cycle of an ABORT (its latency from the write measured on two
       frames it cuts) two and one cycles before the commit point, at it, and
       one to three cycles after it: abort word and ``strat_disarm_o`` in
       ``k + 1`` or a committed frame, the RST sequence, ``SND_NXT``, RESET
       and ARM_REFUSED. A frame that completes is followed by an ARM of the
       session checked in ``p + 1``, which places the kill in the same run. It
       must be accepted and disarmed with ``strat_disarm_o`` in exactly
       ``k + 1`` when ``k`` is ``p + 2`` or later, and refused with
       ``REFUSE_NOT_ESTAB`` otherwise, so a kill at the commit point or one
       cycle after it is placed to within those two cycles
   * - ``kill_commit_point_retry_limit``
     - the commit point 2 to 7 cycles after the expiry tick of a retry-limit
       kill (kill cycle ``n + 5``), with the same checks and the same ARM
       after a frame that completes
   * - ``rst_commit_point_boundary``
     - the commit point 3 to 7 cycles after the last FCS byte of a peer RST,
       with the abort word in ``c + 5`` or ``c + 6``, or a committed frame
   * - ``commit_at_reservation_lapse``
     - a COMMIT from ``L - 1`` to ``L + 3`` with an order of another session
       waiting: /S/ in ``t + 2`` up to ``L + 1``, no other /S/ before
       ``L + 3``, and the waiting frame first when it was granted before the
       COMMIT
   * - ``cancel_in_kill_cycle``
     - a CANCEL in ``k - 1``, ``k`` and ``k + 1`` of a retry-limit kill, with
       the frame armed and on the wire: its answer, the abort word, and a
       ``strat_disarm_o`` pulse and ARM_REFUSED only when the kill came first
   * - ``rto_tick_commit_point``
     - the RTO expiry tick 1 cycle before, at, and 1 and 2 cycles after the
       commit point, the frame in the go-back only from ``p + 1``
   * - ``order_room_during_go_back``
     - ACKs of one and two records that a go-back has already resent: ROOM
       follows the ACK, and an order sent while the go-back is still on the
       wire is taken

ACK path tests
~~~~~~~~~~~~~~

These tests send peer segments of one session back to back at line rate, or
place one ACK against another request of the same session, and check what
the interface states: ``SND_UNA``, ``SND_NXT`` and ``SND_WND``, the window
as the arm check sees it from ``c + 5`` and not up to ``c + 3``, which frames
leave and when, duplicate ACKs and fast retransmit. Where a test opens a
window for a waiting order, it reads the scheduler's request register as
``ack_latency`` does and requires it within 6 cycles of the last FCS byte.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``room_after_fast_retransmit``
     - one ARM per run, checked from 4 cycles before to 7 cycles after the
       last payload word of a fast retransmit whose record an ACK covered
       while it was on the wire: ``REFUSE_RETRANSMIT``, then ``REFUSE_ROOM``
       in at most the two check cycles after the last one, then acceptance
   * - ``ack_b2b_window``
     - five back-to-back ACKs that advance ``snd_una`` and hold the right
       edge, the last one leaving 249 to 256 bytes usable: ARMs at ``c + 5``
       of each and ``c + 3`` of the last see the held edge, one at ``c + 5``
       of the last sees the final window, and with a 250-byte order waiting
       the request bit stays clear through the burst and follows the last
       ACK within 6 cycles when it opens. Then five back-to-back window
       updates with nothing outstanding
   * - ``ack_b2b_duplicates``
     - back-to-back duplicate ACKs: three and six give one resend of the head
       and one RETRANSMIT, two before and two after an advancing ACK give
       none, three after it give one
   * - ``ack_b2b_out_of_order``
     - a segment ahead of ``rcv_nxt`` followed at once by the missing one and
       the ahead one again, with and without a second copy: the payload
       verdicts, ``rcv_nxt`` and a pure ACK answering the segment ahead
   * - ``ack_during_send``
     - an ACK and window update whose last FCS byte is 8 cycles before to 2
       cycles after the last payload word of the session's own data frame,
       and the same against the commit point of its speculative frame:
       ``SND_UNA``, ``SND_NXT``, ``SND_WND``, the order that waited for the
       window, and an ARM that the new window admits
   * - ``ack_meets_requests``
     - window-opening ACKs of two sessions back to back, each seen by the
       scheduler within 6 cycles, an order whose last beat is 2 cycles
       before to 8 cycles after the last FCS byte of an ACK of its session,
       and an ABORT written around an ACK that covers everything
   * - ``ack_window_wrap_scale``
     - a peer window scale of 7 and sequence numbers across 2^32: ARMs at
       ``c + 5`` of an ACK that leaves exactly 256 or 255 bytes usable, and
       ``SND_WND``

Lossy peer tests
~~~~~~~~~~~~~~~~

``peer_lossy_a``, ``peer_lossy_b`` and ``peer_lossy_c`` run 5, 7 and 4
sessions over a link that loses, duplicates, reorders and delays segments in
both directions, and corrupts 2% of the frames towards the engine. Loss is
4%, 9% and 3% in the three profiles, and the third also has a slow reader and
small peer buffers. Orders, speculative frames and peer data flow in both
directions, and windows are closed to zero twice. After the link is made
clean again every retransmission must complete and both byte streams of
every session must be whole, once and in order, before the sessions close.
A test also fails when its run saw no lost, duplicated, reordered or delayed
frame, no engine resend, fast retransmit or probe, no peer timeout, fast
resend or zero window, or no speculative frame.

Reset and register tests
~~~~~~~~~~~~~~~~~~~~~~~~

Each reset test checks the outputs in every cycle in reset, every register
against its reset value after the release, and that sessions, orders and
peer data work again afterwards.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``reset_mid_tx_frame``
     - reset in an early, a middle and the last word of a transmitted frame,
       and a reset with data unacknowledged under a short RTO and the RST of
       an ABORT waiting, of which nothing is sent afterwards
   * - ``reset_mid_rx_frame``
     - reset inside a received frame, with the lane going idle or the frame
       going on through the release, and its tail never counted
   * - ``reset_mid_order_packet``
     - reset after three beats of a six-beat order packet, with ``tvalid``
       dropped or the rest presented after the release as a packet of its own
   * - ``reset_mid_payload``
     - reset while ``m_rx_tvalid_o`` waits with ``m_rx_tready_i`` low, and
       between two beats of a segment taken with ``m_rx_tready_i`` high
   * - ``reset_mid_axil``
     - reset with a write address taken and its data not, with write data
       taken and its address not, with a template write waiting for the
       frame builder, and with a read address taken and its data not
   * - ``reset_with_armed_frame``, ``reset_spec_frame_on_wire``
     - reset with a speculative frame armed, and on the wire, and a COMMIT
       held over the release answered with REFUSE_NOT_ARMED
   * - ``first_cycle_after_reset``
     - a register write and read, an order beat, a strategy request and a
       receive frame presented in the last cycle in reset, each taken in the
       first cycle out of it, and events waiting when the reset comes
   * - ``event_stall_many_sessions``
     - the event consumer stalled while sessions open, close from either
       side, abort, reach the retry limit, and send 300 refused ARMs and 300
       dropped orders: one beat per session and code, counts saturating at
       255, life-cycle order, round robin, and OPEN refused while a CLOSED or
       RESET waits
   * - ``register_map_readback``
     - a second reset before the first release ends, every RW field written
       and read back, low address bits ignored, every SLVERR rule, byte
       strobes, one access at a time, and every receive, order and
       ARM_REFUSED counter by reason

How targets are measured
------------------------

Each target of :doc:`interface` is measured by the tests below, against the
limit given there.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Tests
   * - commit to /S/, port reserved and idle
     - ``commit_to_start``, and ``sched_go_first`` in ``dv/unit/tx/sched``
   * - bind to its bytes on the wire
     - ``bind_to_wire``
   * - cancel honored
     - ``cancel_window``
   * - commit to /S/ on a busy port
     - ``busy_port_commit``, and ``sched_busy_bound`` in ``dv/unit/tx/sched``
   * - last FCS byte of an ACK to the updated window
     - ``ack_latency``, and ``cycle5_timing`` in ``dv/unit/tcp_state``
   * - receive rate at the minimum gap
     - ``rx_b2b``, and ``rx_line`` in ``dv/unit/mac``
   * - transmit gap under load
     - ``tx_b2b``, and ``tx_b2b`` in ``dv/unit/mac``
   * - order path at one beat a cycle
     - ``order_throughput_same_session``, ``order_throughput_alternating``,
       and ``ingress_rate`` in ``dv/unit/host``

The ACK target is measured in ``ack_latency``. The session's window is first
closed by a peer ACK with window 0 and an order is committed that cannot
leave, and the test checks that the session's bit in
``dut.u_tx_sched.data_req_q`` is low. The peer then sends a pure window
update (ACK equal to ``snd_una``, window 65535). Cycle 0 is the cycle in which
the last FCS byte of that frame is on ``xgmii_rxd_i``, and the latency is the
first later cycle in which the bit is high. Any sample above 6 fails the test.
This signal is the only internal one the testbench reads.

The transmit gap is measured in lanes from /T/ up to the next /S/. The
monitor keeps the deficit idle count of IEEE 802.3 clause 81.3.1.4, which
starts at 0 out of reset, grows by 12 minus the gap and is floored at 0. A gap
that would take it above 7 is an error. For every frame the monitor also
computes the smallest gap that the rule allows, which is 5 lanes plus the
count, rounded up so that /S/ lands in lane 0. In ``tx_b2b`` every gap that
follows a frame while another session had a committed segment waiting for
more than 40 cycles, within the peer window, must equal that minimum.

The receive rate is measured in ``rx_b2b`` from the /S/ of the first frame to
the last FCS byte of the 256th. The driver keeps the clause 46 minimum gap, so
a minimum-size frame arrives every 10.5 cycles on average, and every frame
must be counted and every segment delivered with ``tuser`` high.

The speculative-path targets are measured by the strategy-port agent, which
records the cycle of every request and of every /S/, byte and abort word on
the transmit lane. ``commit_to_start`` counts from a COMMIT presented with
the port reserved and idle (see :doc:`interface`) to the /S/ of the armed
frame. ``bind_to_wire`` places each BIND in the last cycle that is accepted
for its field, including fields in the fixup's word, and counts to the cycle
the field's first byte is on the lane. ``cancel_window`` presents a CANCEL in
each cycle from the /S/ up to the last payload word and checks that it is
honored up to the cycle before that word and refused in it.
``busy_port_commit`` commits while the longest untagged frame of the test is
on the lane, with /T/ in lane 6 and the deficit at its limit, and compares the
wait with that frame's words plus 3. Each prints ``measure <name> min <n> max
<n> count <n>``.

Cover points
------------

Every test prints its cover counts at the end (``cover <name> <count>``).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Meaning
   * - ``rx start lane 0``, ``rx start lane 4``
     - /S/ position of received frames
   * - ``rx fault <fault>``
     - received frames per injected fault
   * - ``rx VLAN tag``, ``tx VLAN tag``
     - tagged frames in each direction
   * - ``rx SYN-ACK with ISN above 2^31``
     - peer ISN in the upper half of the sequence space
   * - ``rx SYN-ACK with zero window``
     - connection opened at zero window
   * - ``rx segment across 2^32``, ``tx segment across 2^32``
     - sequence wrap inside a segment
   * - ``rx FIN in <state>``
     - peer FIN in ESTABLISHED, FIN_WAIT_1 or FIN_WAIT_2
   * - ``tx FCS ends in lane <n>``
     - every end position of the FCS, so every /T/ placement
   * - ``tx frame of <n> words``
     - frame lengths, in groups of ten words
   * - ``tx TCP checksum 0x0000``
     - the ones' complement zero case on the wire
   * - ``tx pure ACK``, ``tx duplicate or challenge ACK``, ``tx window probe``,
       ``tx data resent``
     - control frames sent
   * - ``order taken``, ``order dropped <reason>``
     - order-path verdicts
   * - ``event <code>``, ``event merged <code>``
     - events delivered, and those with a count above 1

Capture checks
--------------

Captures use the pcap format with nanosecond time stamps (one cycle is
2.56 ns) and link type 1 (Ethernet), and every frame is written with its FCS
as it was on the lane. Tools must therefore be told that an FCS is present.
For tshark you pass ``-o eth.fcs:TRUE -o eth.check_fcs:TRUE``, and
``--disable-heuristic prp_eth``, because otherwise the zero padding of a
tagged minimum-size frame is decoded as a malformed PRP trailer.

``tx.pcap`` holds every frame the engine sent and ``rx.pcap`` every frame sent
to it. ``rx_faults.txt`` names the injected fault of each received frame by
index. ``check_pcap.py`` checks each frame with ``zlib.crc32`` for the FCS and
with scapy, which rebuilds both checksums so that the field is compared with
the exact expected value. It then runs tshark with IPv4 and TCP checksum
validation on each capture, and a third time on ``both.pcap`` (both
directions merged by time stamp) to report the TCP analysis flags. A
transmitted frame fails on any FCS, checksum or malformed-packet finding. A
received frame must show exactly the defect that was injected, so the frame
generator is checked too.

Note that tshark (4.4) never checks the FCS of an 802.1Q-tagged frame. It
shows those four bytes as the VLAN trailer, or as payload after an unknown
EtherType, so on tagged frames the FCS is checked by ``zlib.crc32`` alone. The
script still requires a VLAN trailer, when tshark reports one, to end with the
frame's FCS.

Before each capture check, the script runs a self-test on a hand-made capture
with a good frame, a frame whose TCP checksum computes to 0x0000, the same
frame with 0xFFFF in its checksum field, a bad FCS and a bad TCP checksum.
tshark must pass the 0x0000 frame and flag the bad ones, and the scapy check
must flag the 0xFFFF frame. You run the self-test alone with
``python3 dv/scripts/check_pcap.py --self-test``. A missing scapy or tshark
makes the check fail.

You install the tools with ``pip install scapy`` and
``DEBIAN_FRONTEND=noninteractive apt-get install -y tshark``.

Unit testbenches
----------------

The units with the hardest contracts have testbenches of their own. Each
drives its unit at its ports and checks it against a model written from the
specification. The unit guides describe the checks, and the tables below list
the tests.

MAC testbench
~~~~~~~~~~~~~

``dv/unit/mac`` is described in :doc:`mac`. A ``_v<n>`` row repeats its test
on another random stream (``+variant=<n>``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``tx_b2b``, ``tx_b2b_v7``
     - frames back to back with late merges, every gap against the deficit
       count
   * - ``tx_spec``, ``tx_spec_v11``
     - speculative frames with aborts and withdrawn starts at random start
       delays
   * - ``rx_mix``, ``rx_mix_v13``
     - received frames with every fault at gaps down to one byte
   * - ``rx_line``
     - 64-byte frames at gaps of 5 to 12 bytes
   * - ``rx_long``
     - runts and frames around the length limit
   * - ``loop``, ``loop_v17``
     - both lanes at once, the transmit lane looped into a second receiver
   * - ``reset``, ``reset_v5``
     - resets in mid-traffic on both lanes and a start in the first cycle
       after each

Receive parser testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/rx_parse`` and ``dv/unit/rx_parse/egress`` are described in
:doc:`rx_parse`.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``smoke``
     - matched frames, some of them SYN
   * - ``mix``, ``mix_gapless``
     - frames of every kind, with gaps and back to back
   * - ``errors``
     - mostly faulty frames
   * - ``minsize_b2b``
     - minimum-size frames back to back
   * - ``syn_busy``
     - mostly SYN frames, so that the option walker is often busy
   * - ``large``
     - payloads up to 1460 bytes
   * - ``reset``
     - resets in mid-frame, each followed by a frame in the first cycle after
       the release
   * - ``egress/room``
     - directed cases of egress room, parser and egress FIFO together
   * - ``egress/room_random``
     - random segments with a random consumer and long stalls

Session state testbench
~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/tcp_state`` is described in :doc:`tcp_state`.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``random_s2``, ``random_s2_b``, ``random_s8``, ``random_s32``
     - random events, notes, commits, commands and expiries on 2, 8 and 32
       sessions
   * - ``wrap``
     - ISS and peer ISN just below 2^32
   * - ``rfc5961``
     - RST and SYN against the window, with challenge ACKs
   * - ``probe_dr6``
     - a probe answered with ACK equal to ``snd_una`` and a new window
   * - ``dr4``
     - a speculative frame carrying an ACK older than ``rcv_nxt``
   * - ``case5_isn``
     - peer ISN 0x90000000
   * - ``ack_beyond_nxt``
     - an ACK beyond ``snd_nxt`` refused and its segment dropped
   * - ``cycle5_timing``
     - the cycle in which an updated window is seen, with and without an
       early header
   * - ``close_in_syn_sent``, ``syn_retransmit``
     - counterexamples of the pipeline model
   * - ``fin_hold``
     - CLOSE with an order packet open, the FIN after the data
   * - ``abort``
     - ABORT sends one RST
   * - ``syn_sent_answer``
     - unacceptable answers in SYN_SENT and the RST that answers them
   * - ``time_wait_fin``
     - a repeated FIN in TIME_WAIT against the TIME_WAIT expiry
   * - ``probe_recheck``, ``probe_refused``
     - the probe expiry checked again, and probes after a window refusal
   * - ``spec_hooks``
     - speculative notes and commits, and an ACK of a frame before its commit
       point
   * - ``note_before_event``
     - a data note in the cycle before an ACK that covers it
   * - ``kills``
     - ``kill_o`` for an accepted RST, an ABORT and the retry limit
   * - ``syn_note_beside_synack``
     - a repeated SYN note in the cycle in which the SYN-ACK is written

Retransmit buffer testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/rtx`` is described in :doc:`rtx`.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``random_1``, ``random_2``, ``random_3``, ``short_1``, ``short_2``
     - ingress, captures and reads that collide on the banks, partial and
       whole ACKs, with short packets back to back in ``short``
   * - ``partial_ack``
     - a partial ACK, a packet that fills the bank to its last byte, a reread
   * - ``ring_full``
     - 32 records without an ACK and the packet held behind them
   * - ``open``
     - OPEN one cycle after a commit, and a new connection across 2^32
   * - ``throughput``, ``read_load``
     - ingress at one beat a cycle, alone and with the bank read for
       transmit
   * - ``latency``
     - the room and offer latencies of :doc:`rtx`
   * - ``reset``
     - reset in mid-traffic and accesses in the first cycle after it
   * - ``timers``
     - go-back, backoff to the retry limit, fast retransmit, probes,
       TIME_WAIT and SYN_SENT
   * - ``spec``
     - aborted captures, and an RTO while a speculative frame is captured and
       in its commit point's cycle
   * - ``timers_random_1``, ``timers_random_2``, ``timers_random_fast``
     - the random mix with ticks, probes and duplicate ACKs, the last with a
       tick every cycle

Frame builder testbench
~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/spec`` runs ``yl_spec_tx`` alone and is described in :doc:`tx`.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``tpl``
     - stored template sums and every template write rule
   * - ``refuse``
     - every arm refusal with its event, and BIND, COMMIT and CANCEL refusals
   * - ``frame``, ``frame_v2``
     - random frames over sessions, tags, lengths and field layouts
   * - ``fixup``
     - fixups and TCP checksums that come to zero
   * - ``late``
     - binds at their deadline and one cycle late, unbound fields
   * - ``cancel``
     - CANCEL in every phase of the frame
   * - ``resv``
     - the reservation and its lapse
   * - ``disarm``, ``disarm_flood``
     - kill and CLOSE in every phase, with refused ARMs of another session in
       every cycle
   * - ``reset``
     - reset inside a frame and a request in the first cycle after it

Transmit path testbenches
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/tx`` and ``dv/unit/tx/sched`` are described in :doc:`tx`. With
``+mac=0`` (``random_model``) a model of the MAC timing replaces
``yl_mac_tx``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``basic``, ``light``
     - every frame kind at moderate and light load
   * - ``random``, ``random_s2``, ``random_model``
     - 32 sessions with tags, refused bank reads and reopened sessions
   * - ``back_to_back``, ``back_to_back_short``
     - saturated data with no idle cycle beyond the gap
   * - ``aging``
     - every class saturated, aging and round-robin bounds
   * - ``csum_zero``
     - TCP and IPv4 checksums of 0x0000
   * - ``wrap``
     - sequence numbers through 2^32
   * - ``reset``
     - reset in mid-frame and OPEN in the first cycle after it
   * - ``sched_armed``
     - the reservation, and pure ACKs of the armed session
   * - ``sched_go_first``
     - commit to /S/ on an idle and on a busy port
   * - ``sched_withdraw``, ``sched_abort_preamble``
     - a withdrawn start and an abort on the preamble word
   * - ``sched_busy_bound``
     - commit behind the longest frame with the deficit at its limit
   * - ``sched_kill``
     - RTO resend offers around a kill, nothing of the session after its RST
   * - ``sched_answer``
     - RST answers and SYN resends of a session in SYN_SENT

Host testbench
~~~~~~~~~~~~~~

``dv/unit/host`` runs ``yl_host`` with stand-ins for the units around it. A
model of the register file, the order ingress, the egress FIFO and the event
queue predicts every response, commit, payload beat, event beat and counter.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``registers``
     - reset values, random accesses with the event consumer stalled,
       counters, OPEN refused while a CLOSED or RESET waits, template writes
       refused by the builder
   * - ``ingress``
     - packets on many sessions with kills, one beat a cycle on one and on
       four sessions, a packet that meets an ARM, a kill with the stream
       stalled
   * - ``ingress_mss``
     - packets at, one byte over and far over the effective MSS, holes in
       ``tkeep``, with and without backpressure
   * - ``ingress_rate``
     - bursts of packets taken and dropped at one beat a cycle
   * - ``egress``
     - received payload with the consumer always ready, with random
       backpressure and stalled for long periods
   * - ``egress_early``
     - verdicts up to two cycles before the last beat, and a frame without
       room for its last beats
   * - ``events``
     - a long stall under events of every session, counts saturating at 255,
       life-cycle order, OPEN refused while CLOSED or RESET waits
   * - ``reset``
     - resets in mid-traffic, registers back at their reset values, accesses
       in the first cycle after the release

Register header check
~~~~~~~~~~~~~~~~~~~~~

``dv/unit/regs`` has one test, ``header``. It compiles the C register header
``sw/yl_toe_regs.h`` into the testbench through DPI-C and compares every
constant and enum value of the header with ``yl_pkg`` and ``yl_reg_pkg``, in
both directions. It also checks that the fields of each register fit in 32
bits without overlapping.

Code coverage
-------------

You measure code coverage with ``make coverage``. ``make test`` builds every
testbench with ``--coverage-line --coverage-user``, so each test leaves its
data file in ``build/sim``, and ``make coverage`` runs ``make test`` first
(once per ``make`` command) and then ``scripts/coverage_report.py``. The
script merges the data file of each test
with ``verilator_coverage``, keeps the points in ``rtl/``, prints a line and
branch figure per RTL file and in total, and checks the cover points of the
test plan.

The figures count Verilator's own coverage points, as Verilator 5.052 places
them:

* A line point sits on every block of statements: the body of a process, the
  body under ``if``, ``else if`` and ``else``, and every ``case`` item,
  ``default`` included. Each point names the source lines of its block. A
  source line is covered when every line point that names it has been
  reached at least once.
* A branch point sits on each arm of every ``if`` and every ``?:``. An ``if``
  without ``else`` still has an ``else`` point. Note that ``case`` items are
  line points, not branch points.

A continuous assignment without ``?:`` carries no point, so a module that
only connects instances (``yl_rtx``, ``yl_host``) has none and is listed as
such. A point is counted once per source position, and its counts are
summed over every instance and every test, unit and top level alike. A line
that any testbench reaches is therefore covered. Toggle coverage is not
measured.

Both figures must reach 90% over all RTL files together. Every name in the
cover point table above must be hit at least once, and a name with a
placeholder (``event <code>``) counts as hit when any value was hit. The
names are read from the ``cover`` lines that the tests print and from the
``YL_COVER`` properties and covergroup bins in the data, so a point can be
moved into the RTL without changing this table. A test that stops on an
error writes no data file, and its printed cover counts are not used either.
The report exits non-zero when a figure is below its target, a cover point
is never hit, a test left no data file, or an exclusion is malformed or
stale.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Output in ``build/sim``
     - Contents
   * - ``merged.dat``
     - all tests merged by ``verilator_coverage --write``
   * - ``missed.txt``
     - every RTL point never reached, as file, line and point name
   * - ``annotated/``
     - sources annotated by ``verilator_coverage --annotate-points``

You can report on some testbenches alone, for example after
``python3 dv/run_tests.py unit/mac --coverage``, with
``python3 scripts/coverage_report.py build/sim unit/mac``. The
cover points are then missed, because only the top-level tests print them.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage_exclusions.txt``, one a line, as
``file | source text | point | reason``. The source text must appear on
exactly one line of the file, so an entry follows its line when the file is
edited. The point is ``line``, ``branch`` or a Verilator point name (``if``,
``else``, ``elsif``, ``case``, ``cond_then``, ``cond_else``, ``block``).

Only code that cannot be reached by design may be excluded, such as code
that exists only for an assertion, or the ``default`` item of a ``case`` that
already covers every value. The reason must say why the code cannot be
reached. Code is never excluded to reach the target. An entry that matches
no point fails the report, and so does an excluded point that a test
reached.

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``dv/formal`` with SymbiYosys in
``build/formal`` (``make formal BUILD=<dir>`` moves it) and prints the result
and run time of each proof. A proof fails when an assertion fails, when it
stays undecided, or when it runs past its time limit of 600 s. An unbounded
proof holds in every reachable state. A bounded proof holds only for the
first cycles after reset, up to the depth given in the table.

Each proof wraps the real unit in a formal module at two sessions, and one
scheduler proof runs again at three. The module models the unit's neighbours
with ``assume`` statements, keeps shadow state, and states every property as
an immediate assertion, because Yosys does not read SVA implications or
sequences. Each property is written again as concurrent SVA, in the unit or at
the top, so that Verilator checks it in every test.

.. list-table::
   :header-rows: 1
   :widths: 14 36 22 14 14

   * - Proof
     - Properties
     - Engine
     - Depth
     - Time
   * - ``tx_sched``
     - ``yl_tx_sched``: no second descriptor for a session before its note,
       no ordinary start while the port is reserved, the armed frame starts
       only from ``go``, no frame of the armed or a killed session but those
       allowed in :doc:`tx`
     - ``abc pdr``
     - unbounded
     - 5 s
   * - ``tx_sched_wait``
     - ``yl_tx_sched``: the waiting bound of each ordinary class and of the
       data and control request of each session
     - k-induction, smtbmc yices
     - unbounded (induction length 4)
     - 2 s
   * - ``tx_sched_wait3``
     - ``yl_tx_sched``: the same bounds at three sessions
     - k-induction, smtbmc yices
     - unbounded (induction length 4)
     - 5 s
   * - ``tcp_seq``
     - ``yl_tcp_state``: invariant 1, the sequence space advances only on
       commit
     - k-induction, smtbmc yices
     - unbounded
     - 36 s
   * - ``tcp_ack``
     - ``yl_tcp_state``: invariant 4, an ACK beyond ``snd_nxt`` is never
       accepted
     - k-induction, smtbmc bitwuzla
     - unbounded
     - 99 s

The times are the wall-clock times of one ``make formal`` run held to two
cores (``taskset -c 0,1``) on a shared machine with a load average above 30.
The proofs run one after another and took 2 min 28 s in all, of which 1 min
29 s was processor time.

Scheduler
~~~~~~~~~

The scheduler proofs use the wrapper ``dv/unit/tx/formal/tx_sched_formal.sv``
with ``AgeLimit`` = 2, at two sessions and, for ``tx_sched_wait3``, at three.
It models the builder's prep slot, the MAC's start and end, the arm checks and
the kill with ``assume`` statements. Each frame ends 1 to 8 cycles after its
``tx_start``, its length chosen freely for every frame (``FrameLenW`` = 3),
and the MAC may hold a start for any number of cycles. An armed session's
frame in the prep slot is dropped unless it is a pure ACK decided while
``ack_hold`` was low, and that pure ACK is eligible and counted like any other
control request. ``cmd`` and ``rst_answer`` are tied low, so a killed session
stays killed and no SYN_SENT answer is sent, and ``hdr_valid`` is tied high.

``AgeLimit`` is 2 instead of the RTL's 4, so that every case of the aging
fits in a short induction window. It is the smallest value that the RTL
accepts.

A request is ready once it has waited for 4 cycles in a row, the latency
from a request to a pick. It waits while it is up, while its session has no
frame granted, is not armed (a pure ACK excepted while ``ack_hold`` is low)
and has no armed frame on the wire, and while the session is not killed (an
RST excepted). A control request also restarts when its kind changes. The
wrapper reads each decision from the scheduler by hierarchical name and
counts, for each class and for the data and control request of each
session, the decisions that the request loses while it stays ready. The
count restarts when the request wins, when it is not ready at a decision,
and at a decision in a kill cycle, where the pick of the killed session is
dropped without aging its class. Each decision reaches the builder two
cycles later. The proof shows:

.. list-table:: Waiting bounds proved with ``AgeLimit`` = 2
   :header-rows: 1
   :widths: 52 24 24

   * - Wait, in consecutive decisions while ready
     - Two sessions
     - Three sessions
   * - a ready class (retransmit, new data or control) loses at most
       ``AgeLimit + 2``
     - 4
     - 4
   * - a ready data or control request of a session loses at most
       ``NumSessions * (AgeLimit + 2) + NumSessions - 1``
     - 9
     - 14

The retransmit head is a single request, so its class bound is its own.

The bounds are stated in decisions. The proofs cover every frame length from 1
to 8 cycles and every delay of the builder and the MAC. The bounds need
auxiliary invariants to be inductive, and these are proved with them. The
scheduler's in-flight, slot, wire and speculative state match the wrapper's
shadow state, and a ready request is always in the pick of its class at the
decision. The retransmit class loses at most as many decisions as its age, the
data class at most ``AgeLimit + 1``, and the control class at most 2 decisions
once aged, with the ages of the other two classes constrained as the aging
rule allows. A session waits at most the wait of its class plus
``AgeLimit + 3`` for each other session that won the class during its wait,
and each such session comes after it in the round-robin order that starts at
the pointer, so none wins the class twice. Both waiting proofs run to a depth of 8 cycles,
and their induction closes at a length of 4.

The count restarts when a request is masked, because the count over every
eligible decision exceeds the bound. A masked request is invisible to the
round-robin pointer, so it can be passed again after each mask. For example,
session 0 keeps a data request while its own retransmissions win over it, and
session 1's data is granted each time session 0 is in flight. A bounded search
from reset (``abc bmc3``, with the inputs narrowed to this case) counts 10
losses of session 0's data request at cycle 104, against a bound of 9. The
bound table of :doc:`tx` counts over every eligible decision and does not hold
in that case.

At two sessions the one-frame-per-session rule alone keeps a ready session
from being passed twice in its class, so ``tx_sched_wait`` does not depend on
the round-robin pointers, and a stuck data or control pointer passes it.
``tx_sched_wait3`` runs the same wrapper at three sessions, where the
pointers decide, and it fails with either pointer stuck.

Session state
~~~~~~~~~~~~~

Both proofs use the wrapper ``dv/formal/tcp_state_formal.sv``, which drives
``yl_tcp_state`` (with ``yl_tcp_check`` and ``yl_tcp_event``) from free
inputs: receive headers and events with any flags, sequence, ACK and window,
commits, send notes, timer expiries, host commands and configuration. It assumes only what the
neighbours guarantee in :doc:`units`:

* an OPEN finds its session CLOSED, with no commit or note of the session in
  that cycle,
* a commit starts at the commit tail, keeps the committed bytes not yet sent
  within the 4 KiB bank, and comes only while the session is synchronized,
  after its SYN and before its FIN (``tcp_ack`` also keeps every
  unacknowledged byte within the bank, as the free space of :doc:`rtx` does),
* a speculative commit comes with its own ``CLS_SPEC`` note and only while no
  committed byte is unsent,
* a data note starts at ``snd_nxt`` and carries at most the committed bytes not
  yet sent, the SYN is sent at the ISS before the session is synchronized, and
  the FIN at ``snd_nxt`` once every committed byte is sent,
* every receive event follows its own header, and events are at least two
  cycles apart (the shortest frame takes eight).

Shadow state keeps the ISS of the last OPEN, counts the committed bytes not
yet sent, and notes the SYN and FIN sent since the OPEN. The assertions are:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Invariant
     - Assertion
   * - 1
     - the commit tail changes only on an ordinary commit or a speculative
       commit point, by exactly the committed length, or on an OPEN, which
       loads ISS + 1
   * - 1
     - ``snd_nxt`` changes only on a send note, to its end, or on an OPEN,
       which loads the ISS
   * - 1
     - ``snd_nxt`` never passes the commit tail but for the FIN, and the
       distance between them equals the committed bytes not yet sent (plus one
       before the SYN)
   * - 4
     - ``snd_una`` never passes ``snd_nxt``, and stays within one bank of it
       and of the commit tail
   * - 4
     - a receive event whose ACK is beyond ``snd_nxt`` in its arrival cycle
       changes neither ``snd_una`` nor ``snd_wnd`` in that cycle or the next

Both proofs are k-induction of length 1. Facts about state inside the unit
strengthen the induction and are proved with the rest: the pending header,
the registered compare results and the injection context match the session
they belong to, and a session that was never opened holds its reset values.
``tcp_seq`` asserts the sequence space facts and ``tcp_ack`` assumes them,
which is sound because ``tcp_ack`` only adds assumptions to those of
``tcp_seq``.

Concurrent assertions
~~~~~~~~~~~~~~~~~~~~~

The same properties are checked in every top-level test by the concurrent
assertions at the end of ``yl_toe``. The scheduler's own assertions cover its
grants. The waiting bounds are counted at the top from the scheduler's own
eligibility and picks, at its RTL ``AgeLimit`` of 4 and 32 sessions (6
decisions for a class, 223 for a session request). As in the proof, a count
restarts at a decision in which the class or request is not eligible, and at
a decision in a kill cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Checks
   * - ``a_inv1_tail_on_commit``, ``a_inv1_tail_by_length``
     - the commit tail moves only on a commit, by its length, or on an OPEN
   * - ``a_inv1_open_loads_iss``
     - an OPEN loads ISS + 1 into the commit tail and the ISS into ``snd_nxt``
   * - ``a_inv1_nxt_on_note``, ``a_inv1_nxt_within_tail``
     - ``snd_nxt`` moves only on a send note, and passes the commit tail by
       the FIN at most
   * - ``a_inv1_data_within_tail``, ``a_inv1_spec_with_commit``
     - a data note ends within the commit tail, and a speculative note comes
       with its commit
   * - ``a_inv2_bank_not_overrun``, ``a_inv2_unacked_held``
     - in a synchronized session the bank is never overrun, and ``snd_una``
       lies in the part of the bank not yet freed (``bank_free`` counts from the
       line of the oldest byte still held), so no unacknowledged byte is
       reclaimed
   * - ``a_inv4_una_within_nxt``
     - ``snd_una`` never passes ``snd_nxt``
   * - ``a_inv4_beyond_refused``
     - an event with an ACK beyond ``snd_nxt`` changes neither ``snd_una`` nor
       ``snd_wnd`` in its cycle or the next
   * - ``a_class_wait_bound``
     - a class loses at most 6 consecutive decisions in which it has an
       eligible pick
   * - ``a_data_wait_bound``, ``a_ctl_wait_bound``
     - a session request loses at most 223 consecutive decisions in which it
       is eligible

Planted faults
~~~~~~~~~~~~~~

Each proof was run on a copy of the RTL outside the repository with one line
changed, to show that it can fail. An undecided proof counts as failed. Where
a row gives a second result, it is a bounded search from reset with
``abc bmc3`` that finds a failing trace, and for a class bound it checks the
bounds without the auxiliary invariants (``-D BOUNDS_ONLY``):

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Proof
     - Fault
     - Result
   * - ``tx_sched``
     - ``yl_tx_sched``: ``busy`` without ``in_flight_q``
     - fails, a session is handed a second frame before its note (11 cycles)
   * - ``tx_sched_wait``
     - ``yl_tx_sched``: ``class_aged`` tied low (fixed priority)
     - undecided (induction counterexample); from reset, the new-data class
       loses a fifth decision (28 cycles)
   * - ``tx_sched_wait``
     - ``yl_tx_sched``: ``ctl_armed_mask`` ignores ``ack_hold``, so the armed
       session's pure ACK is never released
     - fails, a ready pure ACK is missing from the control pick (5 cycles);
       from reset, the control class loses a fifth decision (29 cycles)
   * - ``tx_sched_wait3``
     - ``yl_tx_sched``: ``ctl_ptr_q`` not advanced on a control win
     - fails, a session wins the control class twice during another
       session's wait (6 cycles)
   * - ``tx_sched_wait3``
     - ``yl_tx_sched``: ``data_ptr_q`` not advanced on a data win
     - undecided (induction counterexample); from reset, a session wins the
       data class twice during another session's wait (8 cycles)
   * - ``tcp_seq``
     - ``yl_tcp_state``: an ordinary commit moves the tail one byte too far
     - fails, the tail moves by more than the committed length (6 cycles
       from reset in BMC)
   * - ``tcp_ack``
     - ``yl_tcp_event``: ``ack_beyond_nxt`` ignored at the apply stage
     - fails, ``snd_una`` passes ``snd_nxt`` and an ACK beyond it moves
       ``snd_una`` (7 cycles from reset in BMC)
