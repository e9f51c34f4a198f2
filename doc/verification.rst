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
     - the tests
   * - ``dv/top/tb_toe.sv``
     - top module ``tb_toe``: clock, tick every 100 cycles, watchdog, ``yl_toe``
   * - ``dv/scripts/check_pcap.py``, ``dv/top/post_check``
     - capture checks run after a passing simulation

The shared classes in ``dv/common`` are compiled as the package ``yl_tb_pkg``,
so a unit testbench can reuse them by listing ``dv/common/yl_tb_if.sv`` and
``dv/common/yl_tb_pkg.sv`` in its ``files.f``.

Running the tests
-----------------

You run the top-level tests with the project runner::

   python3 dv/run_tests.py top
   python3 dv/run_tests.py top --test ack_latency --seed 7

A single test can also be run by hand from the repository root after a build:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Meaning
   * - ``+test=<name>``
     - test to run (default ``e2e_basic``)
   * - ``+seed=<n>``, ``+seed_offset=<n>``
     - seed of every random draw; the offset is added so that one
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
test asks for them. The transmit side uses the wider eight-lane rule
described under the scoreboards. It can corrupt the FCS, put /E/ in a given byte, leave a
short frame unpadded, or spoil the IPv4 or TCP checksum.

The peer answers the SYN with a SYN-ACK carrying MSS and window-scale
options. Its ISN is random with bit 31 set in half of the openings, or fixed
by a test. It acknowledges in-order data at once, after a random delay, every
second segment (stretched), or not at all until released. It sends payload
from a per-session queue and closes either before or after the engine. To
avoid egress overflow, it keeps the payload sent but not yet seen on
``m_rx`` under 1400 bytes, except in ``rx_b2b``, where the sink never stalls.

Orders are drawn with random lengths up to the effective MSS. They are queued
only when the model's bank space, less the orders still queued, leaves at
least one effective MSS, so that only ``order_drops`` and
``order_path_never_blocked`` meet the admission limits.

Reference model
---------------

The model keeps, per session, the state of :doc:`tcp` (connection state,
``snd_una``, ``snd_nxt``, commit tail, ``rcv_nxt``, the peer's window edge,
the effective MSS and shift) together with the list of committed segments and
their bytes. A peer segment is applied to the model in the cycle its last FCS
byte is on ``xgmii_rxd_i``, following the receive steps of :doc:`tcp` in
order. An order is decided at its first beat and committed at its last, as in
:doc:`interface`.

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
       exactly for in-order accepted segments; a frame that fails a check may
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

Tests
-----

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
   * - ``e2e_random`` (3 seeds)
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
   * - state of a previous connection after reopening (DR-10)
     - ``reopen_after_time_wait``
   * - ACK target measured at the scheduler register (DR-15)
     - ``ack_latency``
   * - ``ack_sent`` with a peer ISN above 2^31
     - ``peer_isn_high_single_ack``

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
   * - ``spec_random`` (2 seeds)
     - orders, peer data and speculative frames with random binds, commits
       and cancels, and after some ARMs a peer RST (armed, on the wire, near
       the commit point), an ABORT or CLOSE while armed, or an order for the
       armed session. It counts how often each case is reached and fails when
       one is never reached

Review case tests
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``egress_room_stall_header``, ``_payload``, ``_last``
     - the consumer stalled so that room runs out before a segment's header,
       between its header and payload, and on its last word. No ACK ever
       covers a byte not delivered with ``tuser`` high
   * - ``rst_after_kill_rto_same_cycle``, ``_apart``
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
   * - ``order_throughput_same_session``, ``_alternating``
     - order packets at one beat a cycle

How targets are measured
------------------------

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

Code coverage
-------------

You measure code coverage with ``make coverage``. It builds every testbench
again with ``--coverage-line --coverage-user``, runs every test of every
``tests.list`` on its fixed seed in ``build/coverage``, and then runs
``scripts/coverage_report.py``. The script merges the data file of each test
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

   * - Output in ``build/coverage``
     - Contents
   * - ``merged.dat``
     - all tests merged by ``verilator_coverage --write``
   * - ``missed.txt``
     - every RTL point never reached, as file, line and point name
   * - ``annotated/``
     - sources annotated by ``verilator_coverage --annotate-points``

You can report on some testbenches alone, for example after
``python3 dv/run_tests.py unit/mac --coverage --build-dir build/coverage``,
with ``python3 scripts/coverage_report.py build/coverage unit/mac``. The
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
``build/formal`` and prints the result and run time of each proof. The
target fails when a proof fails, stays undecided or runs past its time limit
of one hour. A proof can use the ``smtbmc`` engine with yices, bitwuzla or
boolector, or ``abc pdr``. A bounded proof holds only up to the depth given
in the table.

Yosys does not read SVA implications or sequences. A proof therefore wraps
the unit in a formal module that models its neighbours with ``assume``
statements and states each property as an immediate assertion over shadow
state. Each property must also be written as concurrent SVA in the unit or
its testbench, so that it is checked in Verilator too.

.. list-table::
   :header-rows: 1
   :widths: 15 45 20 20

   * - Proof
     - Property
     - Engine
     - Depth
   * - ``tx_sched``
     - ``yl_tx_sched`` at two sessions: one descriptor per session in
       flight, and bounded blocking of every class, as described in
       :doc:`tx`
     - BMC, smtbmc yices
     - 45 cycles

The wrapper of ``tx_sched`` is kept with the transmit testbench, in
``dv/unit/tx/formal``. No proof covers the sequence space yet (a session's
sequence space advances only on commit, and an ACK beyond ``snd_nxt`` is
never accepted).

Planned tests
-------------

The tests below are part of the plan and not written yet.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``rto_during_speculation``
     - an RTO of the session whose speculative frame is on the wire, before
       and at its commit point (``unit/rtx`` spec covers it at unit level)
   * - ``lost_rst_after_abort``
     - ABORT in CLOSE_WAIT with the RST lost: one RST, RESET, no more frames,
       and the peer's next segment counted as unmatched

