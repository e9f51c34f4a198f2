Verification
============

The top-level testbench drives ``yl_toe`` through its ports only and checks
every frame, payload beat, event, strategy response and register read against
a transaction-level model of the 32 sessions and of the exchange's TCP peer.
The model is written from :doc:`interface` and :doc:`tcp`, never from the
RTL. Every frame on either 25GMII lane is also written to a pcap file, which
scapy, Python's ``zlib.crc32`` and tshark check again after the simulation.
The units with the hardest contracts have testbenches of their own, each
with a model written from the specification.

Testbench structure
-------------------

The testbench is plain SystemVerilog classes, built with Verilator 5.052 and
driven from fixed seeds. Agents sample their ports at the rising edge and
drive with non-blocking assignments, so every check sees the values of the
cycle that has just ended. Agents that care about reset count the edges from
the last one that samples ``rst_ni`` low (``RESET_RELEASE_EDGES`` in
``yl_tb_net.svh``), so they know the first cycle out of reset that
:doc:`interface` gives. Every master holds a request until it is taken, so a
transfer presented in reset is taken from the first cycle out of reset.

The classes shared by every testbench (port bundles, packet helpers with
their own CRC-32 and checksums, the bus agents, the 25GMII driver and
monitor, and the pcap writer) are in ``dv/common`` and compile as the
package ``yl_tb_pkg``. A unit testbench reuses them by listing
``dv/common/yl_tb_if.sv`` and ``dv/common/yl_tb_pkg.sv`` in its
``files.f``. The top-level testbench in ``dv/top`` adds the model, the
environment with the peer and the scoreboards, the test class with its
groups of tests, and the top module ``tb_toe`` with the clock, a tick every
100 cycles unless ``+tick_cycles`` sets another period, and the watchdog.

Running the tests
-----------------

Every testbench is a folder under ``dv`` with a ``files.f``, a ``top`` file
naming its top module and a ``tests.list`` with one test a line. ``make test``
builds each of them with coverage and runs every row of every ``tests.list``
on its fixed seed, and ``make coverage`` reads the coverage data of those runs
(see `Code coverage`_). Tests that are known to fail are listed in
``dv/known_failures.txt``, and the README gives the results. You run one
testbench, or one test of it, with the project runner::

   python3 dv/run_tests.py top
   python3 dv/run_tests.py top --test ack_latency --seed 7
   python3 dv/run_tests.py unit/rtx --build-dir /tmp/sim --jobs 2

A single test can also be run by hand from the repository root after a build:

====================  ========================================================
Plusarg               Meaning
====================  ========================================================
``+test=<name>``      test to run (default ``e2e_basic``)
``+seed=<n>``         seed of every random draw
``+seed_offset=<n>``  added to the seed, so that one ``tests.list`` can hold
                      several seeds of one test
``+outdir=<dir>``     folder for ``tx.pcap``, ``rx.pcap`` and
                      ``rx_faults.txt``
``+max_cycles=<n>``   watchdog bound (default 400000 cycles)
``+trace``            print every frame, order verdict and peer segment as it
                      is checked
``+trace_lanes``      print every non-idle transmit word
``+tick_cycles=<n>``  cycles between timer ticks (default 100)
====================  ========================================================

A test prints a line at each phase, its measured figures and its cover
counts. It ends with ``TEST PASSED`` or with ``TEST FAILED:`` and the count
of errors, the distinct errors and a ``$fatal``. The runner then calls
``dv/top/post_check <outdir>``, and the test passes only if that exits 0.

Stimulus
--------

The receive driver appends the FCS with its own CRC-32, places /S/ in lane 0
or lane 4 and keeps the gap at the clause 46 minimum (a deficit idle count
between 0 and 3 on a 4-lane grid), plus a random number of idle groups when a
test asks for them. The transmit side uses the wider eight-lane rule of
:doc:`interface`. The driver can corrupt the FCS, put /E/ in a given byte,
leave a short frame unpadded, or spoil the IPv4 or TCP checksum.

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
  in-window RST). Such a segment sets ``ack_now`` 4 or 5 cycles after its last
  FCS byte, or 3 when it started in lane 4 and ends in lanes 0 to 3 of a word,
  and a pure ACK answers every reason set by its decision cycle. The
  decision is at most 10 cycles before the ACK's /S/, and exactly 10 when the
  ACK could have started earlier. It can be as early as the /S/ of the
  previous ordinary frame when the ACK starts within 3 cycles of the previous
  frame's /T/, or when an armed or speculative frame may have held the port
  meanwhile. A segment that one pure ACK may or may not have answered allows
  one further repeated ACK. A segment that no pure ACK has answered must get
  one while the port is free, starting at most 14 cycles after the latest of
  its answer reaching the scheduler (7 cycles after its last FCS byte), 4
  cycles after the /T/ of its session's previous frame, and the start of the
  free port.
* A segment is sent again only after ``RTO_INIT - 1`` ticks or after the third
  duplicate ACK.
* A fast retransmit counts as in progress, so an ARM may be refused with
  ``REFUSE_RETRANSMIT``, up to the check cycle of its resend's last payload
  word. An ARM checked in the two cycles after the last such check cycle may
  also be refused with ``REFUSE_ROOM`` for room counted from the resent
  record, because the record is not reclaimed before its resend has left even
  when an ACK covers it. Such a refusal is an error when an ARM checked from
  the resend's /S/ on, and more than two cycles before it, was answered with
  a reason ranked after ``REFUSE_RETRANSMIT`` or accepted.
* Every event must match a cause that the model has already seen, with merged
  events counted once each. A code that was pending for more than 64 cycles
  must drain before any later code of the same session, and an ORDER_DROPPED
  counts as pending from the last beat of its packet.

Scoreboards
-----------

==================  ==========================================================
Stream              Checks
==================  ==========================================================
25GMII transmit     /E/ in every lane up to the third rising edge that samples
                    ``rst_ni`` high, idle from the next cycle and between
                    frames, /S/ in lane 0, preamble and SFD, /T/ followed by
                    idle, no control character inside a frame, 64 to 1522
                    bytes, FCS, a deficit idle count that never leaves 0 to 7
                    (so no gap below 5 lanes), an aborted frame ending with
                    the complement of its FCS
transmitted frames  MAC addresses, 802.1Q tag, every IPv4 field, IPv4 checksum
                    and TCP checksum compared with the exact expected value
                    (0x0000, never 0xFFFF), ports, window field, flags,
                    sequence and ACK against the model, SYN options byte by
                    byte, payload against the committed order, window and
                    effective MSS limits
``m_rx``            session, bytes, order and ``tkeep`` of every segment,
                    ``tuser`` good exactly for in-order accepted segments. A
                    frame that fails a check may push nothing or push a
                    segment that ends with ``tuser`` low
events              code, session, reason (the OR of merged reasons), count,
                    order within a session, no event lost or unexpected
strategy port       ``strat_ready_o`` low in reset and high in every cycle out
                    of reset, one response per request exactly
                    ``STRAT_RSP_LATENCY`` cycles after the cycle it was taken,
                    op, accepted flag and refusal reason
registers           AXI4-Lite responses, ``ID``, reset values of ``ROOM`` and
                    ``MSS``, session state, ``SND_UNA``, ``SND_NXT``,
                    ``RCV_NXT``, and every counter against the frames and
                    drops the test produced
order path          a dropped packet is drained with ``tready`` high from its
                    second beat to its last
==================  ==========================================================

Tests
-----

Each test is a row of the ``tests.list`` of its testbench, named after what
it checks. The table gives the groups. The tests that measure a target are
listed once more under `How targets are measured`_, and the tests that cover
each design-review finding are named in :doc:`design_review`.

===========================  ==================================================
Testbench, group             Tests
===========================  ==================================================
``dv/top`` end to end        ``e2e_basic``: one session from its registers
                             through an order, peer data and CLOSE.
                             ``e2e_random_a`` to ``_c``: 4 to 8 sessions, 300
                             random steps, backpressure on every stream, on
                             three seeds (``+seed_offset``)
``dv/top`` directed          receive faults by reason, order drops by reason,
                             register and command rules, both sequence spaces
                             across 2^32, reset in mid-traffic, and the
                             design-review cases seen at the ports
``dv/top`` speculative       arm refusals, requests refused, unbound fields,
                             zero fixups, window, RST, kill and CLOSE around an
                             armed frame, invariant 4, and the random runs of
                             `Corner cases`_
``dv/top`` review            egress room running out, RTO against a kill,
                             SYN_SENT answers, repeated FIN in TIME_WAIT,
                             probes, OPEN with an RST waiting, order throughput
``dv/top`` retransmit        RTO, backoff, retry limit and fast retransmit,
                             alone and around a speculative frame, probes, free
                             space, reopening, per-session window scale, and a
                             resent FIN behind every segment of its go-back
                             while another session's go-back runs
``dv/top`` FIN and probe     a FIN sent while its go-back waits behind another
                             session's walk, a partial ACK around the expiry,
                             an ACK that ends a go-back early, a FIN-only
                             go-back beside a stalled walk, and no probe with
                             data outstanding or after the FIN
``dv/top`` boundaries        two requests placed on a boundary that
                             :doc:`interface` gives and one cycle or more
                             either side (below)
``dv/top`` ACK path          peer segments of one session back to back
                             (advancing ACKs, window updates, duplicates,
                             out-of-order data), an ACK against the session's
                             own data or speculative frame, an order's last
                             beat, an ABORT or another session's ACK, scaled
                             windows across 2^32, and ``REFUSE_ROOM`` after a
                             fast retransmit (below)
``dv/top`` held sends        a pure ACK owed while a frame of its session is
                             armed, and data held through another session's
                             reservation while its peer closes the window, each
                             swept over the cycles around the COMMIT or the ACK
``dv/top`` send port         a SYN-ACK on either side of the SYN's expiry
                             tick, answers owed while a pure ACK is built or
                             waits behind a long frame, and a FIN whose resend
                             waits behind other go-backs when its ACK arrives
``dv/top`` lossy peer        every byte once and in order through a lossy link
                             (below)
``dv/top`` reset             reset in each phase of every port and of a
                             speculative frame, accesses in the first cycle out
                             of reset, the event queue stalled, the register
                             map read back
``dv/unit/mac``              ``yl_mac_tx`` and ``yl_mac_rx``, as :doc:`mac`
                             describes. A ``_v<n>`` row repeats a test on
                             another random stream (``+variant=<n>``)
``dv/unit/rx_parse``         ``yl_rx_parse``, as :doc:`rx_parse` describes
``dv/unit/rx_parse/egress``  ``yl_rx_parse`` with ``yl_host_egress``, as
                             :doc:`rx_parse` describes
``dv/unit/tcp_state``        ``yl_tcp_state``, as :doc:`tcp_state` describes
``dv/unit/rtx``              ``yl_rtx``, as :doc:`rtx` describes
``dv/unit/spec``             ``yl_spec_tx`` alone, as :doc:`tx` describes
``dv/unit/tx``               ``yl_tx_sched``, ``yl_spec_tx`` and ``yl_mac_tx``,
                             as :doc:`tx` describes
``dv/unit/tx/sched``         directed tests of ``yl_tx_sched`` with
                             ``yl_spec_build`` and ``yl_mac_tx``, as :doc:`tx`
                             describes
``dv/unit/host``             ``yl_host`` with stand-ins for the units around
                             it, against a model of the register file, the
                             order ingress, the egress FIFO and the event queue
                             that predicts every response, commit, payload
                             beat, event beat and counter
``dv/unit/regs``             ``header`` compiles ``sw/yl_toe_regs.h`` through
                             DPI-C, compares every constant and enum value with
                             ``yl_pkg`` and ``yl_reg_pkg`` in both directions,
                             and checks that the fields of each register fit in
                             32 bits without overlapping
===========================  ==================================================

The top-level groups are kept in ``tb_toe_test_pkg.sv`` (end to end and
directed) and in ``tb_toe_spec_tests.svh``, ``tb_toe_review_tests.svh``,
``tb_toe_rtx_tests.svh``, ``tb_toe_boundary_tests.svh``,
``tb_toe_peer_tests.svh``, ``tb_toe_reset_tests.svh``,
``tb_toe_ack_tests.svh``, ``tb_toe_hold_tests.svh`` and
``tb_toe_send_tests.svh``.

Each boundary test places two requests exactly on a boundary that
:doc:`interface` gives (a kill or an RTO tick at the commit point, a COMMIT
at the reservation lapse, a CANCEL in the kill cycle, an ACK during a
go-back), and one cycle or more either side, and checks the outcome stated
there. A test fails when one of its offsets could not be placed. In the kill
tests a frame that completes must be committed and one that ends with /E/
must not be, so that the peer accepts the RST (see `Reference model`_). A
frame that completes is followed by an ARM of its session checked in the
cycle after the commit point ``p``. The kill cycle ``k`` then shows in the
same run: the ARM is accepted and disarmed with ``strat_disarm_o`` in exactly
``k + 1`` when ``k`` is ``p + 2`` or later, and refused with
``REFUSE_NOT_ESTAB`` otherwise. A kill meant for ``p`` or ``p + 1`` is
therefore placed to within those two cycles, and one off by two or more
cycles fails. The ABORT's latency from its write is measured on two frames
it cuts in the same run.

The ACK path tests send peer segments back to back at line rate, or place
one ACK against another request, and check ``SND_UNA``, ``SND_NXT`` and
``SND_WND``, the window as the arm checks see it (from ``c + 5`` and not up
to ``c + 3``), which frames leave and when, and the resends that duplicate
ACKs cause. Where an ACK opens the window for a waiting order, they read the
scheduler's request register as ``ack_latency`` does and require it within 6
cycles of the last FCS byte. ``room_after_fast_retransmit`` checks one ARM per
run, from 4 cycles before to 7 cycles after the last payload word of a fast
retransmit whose record was acknowledged while it was on the wire, and
requires ``REFUSE_RETRANSMIT``, then ``REFUSE_ROOM`` in at most the two check
cycles after the last one, then acceptance.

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

Each reset test checks the outputs in every cycle in reset, every register
against its reset value after the release, and that sessions, orders and
peer data work again afterwards.

Corner cases
~~~~~~~~~~~~

The corner cases named in the requirements are reached by these tests:

===========================================================  ===========================
Corner case                                                  Tests
===========================================================  ===========================
a cancel in the cycle of the last payload word               ``cancel_window``,
                                                             ``spec_random``
an RTO while the session's speculative frame is on the wire  ``rto_during_speculation``
a zero window opening during an arm                          ``zero_window_during_arm``,
                                                             ``spec_random``
sequence wrap at 2^32                                        ``sequence_wrap``,
                                                             ``sequence_wrap_edges``
an RST received in mid-speculation                           ``rst_mid_speculation``,
                                                             ``spec_random``
===========================================================  ===========================

``spec_random_a`` to ``spec_random_e`` run one test on five seeds, each for
120 rounds of orders, peer data and speculative frames with random binds,
commits and cancels. A round may first set up a zero window that reopens
around the ARM's check cycle, a template whose fixup or TCP checksum comes
to zero, an order held by a zero window, an ARM during an order packet, or a
full record ring followed by three duplicate ACKs. After the ARM it may send
a peer RST or an ABORT (while armed, on the wire, or at the commit point), a
CLOSE while armed, or an order for the armed session. Three rounds in four
aim at a required case not yet reached, so every case is reached early. The
test prints how often each required case was reached and the round by which
all were, and fails when one was not reached within the first 60 rounds.

How targets are measured
------------------------

Each target is measured by the tests below against the limit that
:doc:`interface` gives, or, for the transmit gap, against the rule stated in
the table. The speculative-path tests use the strategy-port agent,
which records the cycle of every request and of every /S/, byte and abort
word on the transmit lane. Each test prints
``measure <name> min <n> max <n> count <n>``.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Target
     - Tests
     - How it is measured
   * - commit to /S/, port reserved and idle
     - ``commit_to_start``, and ``sched_go_first`` in ``dv/unit/tx/sched``
     - from a COMMIT presented with the port reserved and idle to the /S/ of
       the armed frame
   * - bind to its bytes on the wire
     - ``bind_to_wire``
     - each BIND is placed in the last cycle that is accepted for its field,
       fields in the fixup's word, at odd offsets and in templates of odd
       length included, and counted to the cycle the field's first byte is
       on the lane
   * - cancel honored
     - ``cancel_window``
     - a CANCEL in each cycle from the /S/ up to the last payload word must
       be honored up to the cycle before that word and refused in it. The
       abort word is checked, including an FCS that spills into the next
       word
   * - commit to /S/ on a busy port
     - ``busy_port_commit``, and ``sched_busy_bound`` in ``dv/unit/tx/sched``
     - a COMMIT while the longest untagged frame of the test is on the lane,
       with /T/ in lane 6 and the deficit at its limit, and the wait compared
       with that frame's words plus 3. ``sched_busy_bound`` sends a 127-byte
       and a 1514-byte frame back to back so that the deficit is 7, and
       commits in the cycle the long frame starts
   * - last FCS byte of an ACK to the updated window
     - ``ack_latency``, and ``cycle5_timing`` in ``dv/unit/tcp_state``
     - 20 window updates under random traffic on three other sessions. The
       session's window is first closed by a peer ACK with window 0 and an
       order is committed that cannot leave, and the session's bit in
       ``dut.u_tx_sched.data_req_q`` must be low. The peer then sends a pure
       window update (ACK equal to ``snd_una``, window 65535). Cycle 0 is the
       cycle in which the last FCS byte of that frame is on ``xgmii_rxd_i``,
       and the latency is the first later cycle in which the bit is high. Any
       sample above 6 fails the test. This signal is the only internal one
       the testbench reads
   * - receive rate at the minimum gap
     - ``rx_b2b``, and ``rx_line`` in ``dv/unit/mac``
     - 256 minimum-size pure ACKs and 1 to 6 byte segments, timed from the
       /S/ of the first frame to the last FCS byte of the 256th. The driver
       keeps the clause 46 minimum gap, so a minimum-size frame arrives every
       10.5 cycles on average, and every frame must be counted and every
       segment delivered with ``tuser`` high
   * - transmit gap under load
     - ``tx_b2b``, and ``tx_b2b`` in ``dv/unit/mac``
     - 120 orders on 8 sessions kept queued. The gap is counted in lanes
       from /T/ up to the next /S/. The monitor keeps the deficit idle count
       of IEEE 802.3 clause 81.3.1.4, which starts at 0 out of reset, grows
       by 12 minus the gap and is floored at 0, and a gap that would take it
       above 7 is an error. For every frame it also computes the smallest
       gap that the rule allows, 5 lanes plus the count, rounded up so that
       /S/ lands in lane 0. Every gap that follows a frame while another
       session had a committed segment waiting for more than 40 cycles,
       within the peer window, must equal that minimum
   * - order path at one beat a cycle
     - ``order_throughput_same_session``, ``order_throughput_alternating``,
       ``ingress_rate`` in ``dv/unit/host``, and ``read_load`` in
       ``dv/unit/rtx``
     - bursts of admissible packets, on one session back to back and on
       sessions in turn, must be taken in as many cycles as they have beats
       with ``tvalid`` high. ``read_load`` does the same while the session's
       bank is read for transmit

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
index, and ``tx_aborted.txt`` lists the transmitted frames cut by /E/.
``check_pcap.py`` checks each frame with ``zlib.crc32`` for the FCS and with
scapy, which rebuilds both checksums so that the field is compared with the
exact expected value. It then runs tshark with IPv4 and TCP checksum
validation on each capture. A transmitted frame fails on any FCS, checksum or
malformed-packet finding. A received frame must show exactly the defect that
was injected, so the frame generator is checked too.

The TCP analysis of tshark runs on ``both.pcap``, which holds both directions
merged by time stamp. A capture of one direction would show half of each
conversation, so tshark would report an ACK of the other direction's data as
"ACKed segment that wasn't captured". Frames with an injected fault and
aborted frames are left out of ``both.pcap``, because the far end never takes
them. Every TCP analysis flag and every other TCP expert message fails the
test, unless ``dv/top/tcp_analysis_allowed.txt`` lists the flag for that
test. Each line of that file names a test, a flag and the reason the test
causes it, for example::

   rto_backoff retransmission the peer stays silent through the backoff

Only tests whose peer loses, holds, repeats or reorders frames, closes its
window, sends faulty or out-of-window segments, or whose engine is reset are
listed. A test with a lossless peer is never listed, so it must show no flag at
all. Flags are named as the ``tcp.analysis`` fields of tshark (``retransmission``,
``duplicate_ack``, ``zero_window`` and so on), and ``ack_nonzero`` names an
ACK field that is nonzero without the ACK flag. A line that cannot be read, or
that names an unknown test or flag, fails every check, and so does an expert
message that the script cannot map to a flag. Only the messages that name a
frame's SYN, FIN or RST flag and the note that a SYN has no SACK-permitted
option pass unlisted. A SYN that tshark marks as reusing the ports of an
earlier connection passes only when that connection has ended on the wire
with an RST or a FIN from each end. The runner passes the test's name to the
script through ``post_check``, and the script run without ``--test`` allows
no flag. Note that a window probe is a pure ACK at ``snd_una`` - 1, which
tshark reports as a keep-alive.

Note that tshark (4.4) never checks the FCS of an 802.1Q-tagged frame. It
shows those four bytes as the VLAN trailer, or as payload after an unknown
EtherType, so on tagged frames the FCS is checked by ``zlib.crc32`` alone. The
script still requires a VLAN trailer, when tshark reports one, to end with the
frame's FCS, and the analysis of ``both.pcap`` passes the note that such a
trailer is no zero padding.

Before each capture check, the script runs a self-test on a hand-made capture
with a good frame, a frame whose TCP checksum computes to 0x0000, the same
frame with 0xFFFF in its checksum field, a bad FCS and a bad TCP checksum.
tshark must pass the 0x0000 frame and flag the bad ones, and the scapy check
must flag the 0xFFFF frame. A second hand-made capture holds a short
conversation in which tshark must flag exactly one resent segment and one
duplicate ACK, and an unlisted duplicate ACK must fail. Expert reports that
cannot be mapped to a flag and malformed lines of the list must fail too. You run the self-test alone with
``python3 dv/scripts/check_pcap.py --self-test``. A missing scapy or tshark
makes the check fail. You install the tools with ``pip install scapy`` and
``DEBIAN_FRONTEND=noninteractive apt-get install -y tshark``.

Code coverage
-------------

You measure code coverage with ``make coverage``. ``make test`` builds every
testbench with ``--coverage-line --coverage-user``, so each test leaves its
data file in ``build/sim``, and ``make coverage`` runs ``make test`` first
(once per ``make`` command) and then ``scripts/coverage_report.py``. The
script merges the data file of each test with ``verilator_coverage``, keeps
the points in ``rtl/``, prints a line and branch figure per RTL file and in
total, and checks the cover points of the test plan.

The figures count Verilator's own coverage points, as Verilator 5.052 places
them. A line point sits on every block of statements (the body of a process,
the body under ``if``, ``else if`` and ``else``, and every ``case`` item,
``default`` included) and names the source lines of its block. A source line
is covered when every line point that names it has been reached. A branch
point sits on each arm of every ``if`` and every ``?:``, and an ``if``
without ``else`` still has an ``else`` point. Note that ``case`` items are
line points, not branch points. A continuous assignment without ``?:``
carries no point, so a module that only connects instances (``yl_rtx``,
``yl_host``) has none and is listed as such. A point is counted once per
source position, and its counts are summed over every instance and every
test, unit and top level alike, so a line that any testbench reaches is
covered. Toggle coverage is not measured.

Both figures must reach 90% over all RTL files together. Every name in the
cover point table above must be hit at least once, and a name with a
placeholder (``event <code>``) counts as hit when any value was hit. The
names are read from the ``cover`` lines that the tests print and from the
``YL_COVER`` properties and covergroup bins in the data, so a point can be
moved into the RTL without changing this table. A test that stops on an
error writes no data file, and its printed cover counts are not used either.
The report exits non-zero when a figure is below its target, a cover point
is never hit, a test left no data file, or an exclusion is malformed or
stale. It writes ``merged.dat`` (every test merged by
``verilator_coverage --write``), ``missed.txt`` (every RTL point never
reached, as file, line and point name) and ``annotated/`` (the sources
annotated by ``verilator_coverage --annotate-points``) to ``build/sim``.

You can report on some testbenches alone, for example with
``python3 scripts/coverage_report.py build/sim unit/mac`` after
``python3 dv/run_tests.py unit/mac --coverage``. The cover points are then
missed, because only the top-level tests print them.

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
       allowed in :doc:`tx`, no decided frame starts more than two cycles
       after its request changed, ``snd_una`` covered it or its session's
       speculative frame started, and every withdrawn resend is reported on
       ``rtx_withdrawn`` two cycles after its drop, and only a covered one
     - ``abc pdr``
     - unbounded
     - 83 s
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
     - 2 s
   * - ``tcp_seq``
     - ``yl_tcp_state``: invariant 1, the sequence space advances only on
       commit
     - k-induction, smtbmc yices
     - unbounded
     - 24 s
   * - ``tcp_ack``
     - ``yl_tcp_state``: invariant 4, an ACK beyond ``snd_nxt`` is never
       accepted
     - k-induction, smtbmc bitwuzla
     - unbounded
     - 28 s

The times are the wall-clock times of the proofs in one ``.ci/run`` on two
cores, where ``make formal`` took 107 s in all.

Scheduler
~~~~~~~~~

The scheduler proofs use the wrapper ``dv/unit/tx/formal/tx_sched_formal.sv``
at two sessions and, for ``tx_sched_wait3``, at three. ``AgeLimit`` is 2, the
smallest value that the RTL accepts, instead of the RTL's 4, so that every
case of the aging fits in a short induction window. The wrapper models the
builder's prep slot, the MAC's start and end, the arm checks and the kill with
``assume`` statements. Each frame ends 1 to 8 cycles after its ``tx_start``,
its length chosen freely for every frame (``FrameLenW`` = 3), and the MAC may
hold a start for any number of cycles. An armed session's frame in the prep
slot is dropped unless it is a pure ACK decided while ``ack_hold`` was low,
and that pure ACK is eligible and counted like any other control request. A
frame that the scheduler withdraws is dropped as well, and the data, control
and retransmit requests and ``snd_una`` may change at any time. ``cmd`` and
``rst_answer`` are tied low, so a killed session stays killed and no SYN_SENT
answer is sent, and ``hdr_valid`` is tied high.

A request is ready once it has waited for 4 cycles in a row, the latency from
a request to a pick. It waits while it is up, while its session has no frame
granted, is not armed (a pure ACK excepted while ``ack_hold`` is low) and has
no armed frame on the wire, and while the session is not killed (an RST
excepted). A control request also restarts when its kind changes. The wrapper
reads each decision from the scheduler by hierarchical name and counts, for
each class and for the data and control request of each session, the decisions
that the request loses while it stays ready. The count restarts when the
request wins, when it is not ready at a decision, and at a decision in a kill
cycle or in the cycle after a speculative start, where the pick of the killed
session or of the session whose speculative frame has just started is dropped
without aging its class. Each decision reaches the builder two cycles later.
The proof shows:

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

The retransmit head is a single request, so its class bound is its own. The
proofs cover every frame length from 1 to 8 cycles and every delay of the
builder and the MAC. Both run to a depth of 8 cycles, and their induction
closes at a length of 4 with auxiliary invariants that are proved with the
bounds. Among them, the retransmit class loses at most as many decisions as
its age, the data class at most ``AgeLimit + 1`` and the control class at
most 2 decisions once aged, and a session waits at most the wait of its
class plus ``AgeLimit + 3`` for each other session that won the class during
its wait, none of which wins it twice.

The count restarts when a request is masked, because a count over every
eligible decision has no bound, as :doc:`tx` explains. A masked request is
invisible to the round-robin pointer, so it can be passed again after each
mask. For example, session 0 keeps a data request while its own
retransmissions win over it, and session 1's data is granted each time
session 0 is in flight. A bounded search from reset (``abc bmc3``, with the
inputs narrowed to this case) counts 10 losses of session 0's data request
at cycle 104, against a bound of 9.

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
commits, takes and send notes, timer expiries, host commands and configuration. It
assumes only what the neighbours guarantee in :doc:`units`:

* an OPEN finds its session CLOSED, with no commit or note of the session in
  that cycle,
* a commit starts at the commit tail, keeps the committed bytes not yet sent
  within the 4 KiB bank, and comes only while the session is synchronized,
  after its SYN and before its FIN (``tcp_ack`` also keeps every
  unacknowledged byte within the bank, as the free space of :doc:`rtx` does),
* a speculative commit comes with its own ``CLS_SPEC`` note and only while no
  committed byte is unsent,
* a data note starts at ``snd_nxt`` and carries at most the committed bytes not
  yet sent, every SYN carries the ISS and the first one is sent before the
  session is synchronized, and the FIN is at ``snd_nxt`` once every committed
  byte is sent,
* every receive event follows its own header, and events are at least two
  cycles apart (the shortest frame takes eight).

Shadow state keeps the ISS of the last OPEN, counts the committed bytes not
yet sent, and notes the SYN and FIN sent since the OPEN. The assertions are:

=========  ==================================================================
Invariant  Assertion
=========  ==================================================================
1          the commit tail changes only on an ordinary commit or a
           speculative commit point, by exactly the committed length, or on
           an OPEN, which loads ISS + 1
1          ``snd_nxt`` changes only on a data note, a speculative commit
           point, or the first SYN or FIN note since the OPEN, to the note's
           end, or on an OPEN, which loads the ISS
1          ``snd_nxt`` never passes the commit tail but for the FIN, and the
           distance between them equals the committed bytes not yet sent
           (plus one before the SYN)
4          ``snd_una`` never passes ``snd_nxt``, and stays within one bank of
           it and of the commit tail
4          a receive event whose ACK is beyond ``snd_nxt`` in its arrival
           cycle changes neither ``snd_una`` nor ``snd_wnd`` in that cycle or
           the next
=========  ==================================================================

Both proofs are k-induction of length 1, strengthened by facts about state
inside the unit that are proved with the rest (the pending header, the
registered compare results and the injection context match their session,
and a session never opened holds its reset values). ``tcp_seq`` asserts the
sequence space facts and ``tcp_ack`` assumes them, which is sound because
``tcp_ack`` only adds assumptions to those of ``tcp_seq``.

Concurrent assertions
~~~~~~~~~~~~~~~~~~~~~

The same properties are checked in every top-level test by the concurrent
assertions at the end of ``yl_toe``, and the scheduler's own assertions
cover its grants. The ``a_inv1_*`` assertions state invariant 1 as the
proof does. The commit tail moves only on a commit, by its length, or on an
OPEN, which loads ISS + 1 into it and the ISS into ``snd_nxt``. ``snd_nxt``
moves only on a send note and passes the commit tail by the FIN at most. A
data note ends within the commit tail, and a speculative note that is not
aborted comes in the cycle of its session's commit, with the same sequence
number. ``a_inv4_una_within_nxt`` and ``a_inv4_beyond_refused`` state
invariant 4.

Invariant 2 has no proof. ``a_inv2_bank_not_overrun`` and
``a_inv2_unacked_held`` check that in a synchronized session the bank is
never overrun and that ``snd_una`` lies in the part of the bank not yet
freed (``bank_free`` counts from the line of the oldest byte still held), so
no unacknowledged byte is reclaimed.

The waiting bounds are counted at the top from the scheduler's own
eligibility and picks, at its RTL ``AgeLimit`` of 4 and 32 sessions.
``a_class_wait_bound`` allows a class to lose at most 6 consecutive
decisions in which it has an eligible pick, and ``a_data_wait_bound`` and
``a_ctl_wait_bound`` allow a session request at most 223 consecutive
decisions in which it is eligible. As in the proof, a count restarts at a
decision in which the class or request is not eligible, and at a decision
in a kill cycle.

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

Mutants
-------

``make mutants`` plants one-line faults in copies of the RTL and runs a test
against each copy, to show that the tests notice a wrong line. Each fault is a
row of ``dv/mutants/mutants.csv``, which gives the file and line, the old and
new text, the class (control or data), the operator and the test. The test is
a testbench folder under ``dv`` (``unit/mac``), which runs every test of that
testbench, or one test of it (``top/e2e_basic``). ``scripts/draw_mutants.py``
drew the lines with ``shuf`` and picked each fault from a fixed operator
list. Rows are only added, and a row leaves the table only when its line is
gone or it does not build. ``dv/mutants/README.rst`` records how each batch of
rows was drawn.

A row is killed when its test fails, including by the cycle watchdog. A build
error or a wall-clock time-out (900 s per row, build included) is never a
kill. A row that survives must be proved equivalent by eqy (listed in
``equivalent.txt``, with its script in ``dv/mutants/eqy``), waived (at most
two rows, in ``waivers.txt``) or listed as a known survivor (in
``known_survivors.txt``), each with its reason. Any other survivor, time-out or
build error fails ``make mutants``.

Every RTL file with logic must have at least two enabled rows, and at least
one of them in control where the file has a control line. ``make mutants``
checks this before it runs the rows and fails when a file falls short.
``yl_tcp_check`` has no control line, because its compare stage reads a
registered fetch and selects nothing, so its two rows are datapath rows. The files below have no logic of their own
and are exempt, as listed in ``dv/mutants/no_logic.txt``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Reason
   * - ``yl_rtx.sv``
     - connects the banks, records and timers by name
   * - ``yl_host.sv``
     - connects its four units and passes each session's status through the
       view functions of ``yl_pkg``
   * - ``yl_reg_pkg.sv``
     - register addresses, field positions and types only

A row counts as control when its line names a control signal (a valid, ready,
request, state, start or similar name), an ``if`` or a ``?:`` select. This is
a text rule. Rows 56, 81 and 88 count as control but change a checksum or CRC
datapath (the CRC ``state`` variable, the end-around carry select and the
conditional CRC feedback), so ``yl_crc32_pkg`` and ``yl_pkg`` have no row
that changes a decision.

Each copy holds ``rtl`` and ``dv`` and is deleted once its log
``build/mutants/mNN.log`` is written, and each eqy work folder once its log is
written. Up to ``--jobs`` rows run at once, each on two test jobs.

Results
~~~~~~~

The figures are of one ``.ci/run`` on a clean clone on eight cores of a
shared machine, in which ``make mutants`` ran every one of the 82 enabled
rows in 19 minutes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rows
   * - killed (71)
     - 1, 2, 4, 5, 7 to 9, 11 to 15, 17, 19 to 21, 24 to 29, 31 to 38, 40,
       41, 43, 45 to 54, 56, 59 to 66, 68 to 70, 72 to 82, 84 to 88
   * - proved equivalent by eqy (9)
     - 18, 30, 42, 44, 55, 57, 58, 67, 71
   * - waived (2)
     - 16, 22

Row 54, which holds the block in reset, is killed by the AXI4-Lite master's
handshake limit of 20,000 cycles in ``top/e2e_basic``.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``prove_equivalent.py`` applies the row to a copy, runs eqy on the design
against the copy, and passes only when every partition is proved. Every proof
reads the RTL with ``-D SYNTHESIS`` and starts each register at zero on both
sides, which for a register with a reset is its reset value. A proof of a unit
with sessions runs at two sessions, as the formal checks do, and each of these
mutated lines is the same at any session count. Where a proof assumes more,
the table says so.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Row
     - File
     - Why no output changes, and what else the proof assumes
   * - 18
     - ``yl_rtx_timers``
     - the retry limit sets ``limit_q`` in the cycle that the mutant keeps
       ``run_q`` set, and ``limit_q`` masks the extra expiry
   * - 30
     - ``yl_rtx_timers``
     - the cycle after an OPEN takes the TIME_WAIT branch, which stops the
       timer as the normal branch does. The proof assumes the state owner's
       guarantee that the opened session has nothing outstanding and no ACK
       in the two cycles after the OPEN.
   * - 42
     - ``yl_mac_rx``
     - the extra loop pass writes a byte outside the output word, which the
       language drops
   * - 44
     - ``yl_rx_match``
     - the extra reset loop pass writes outside the array
   * - 55
     - ``yl_rst_sync``
     - the shift reads above the register, and the assignment keeps only the
       low bits, which are unchanged
   * - 57
     - ``yl_crc32_pkg``
     - the extra loop pass writes a row outside the CRC-32 matrix
   * - 58
     - ``yl_spec_build``
     - the word counter and ring pointer also step on the last word and while
       no word is valid, and every start reloads both before ``out_valid_q``
       lets an output read them. The counter and pointer have no reset, and
       the proof lets them start at any value, chosen separately on each side.
   * - 67
     - ``yl_spec_tx``
     - the reset value changes ``frame_ack_o`` only before the first start.
       The proof holds that output at zero until the first start, because it
       has no value and nothing samples it there.
   * - 71
     - ``yl_toe``
     - the extra pass of the view loop writes outside each view array and its
       reads feed nothing. The units below ``yl_toe`` are read as black boxes,
       so the proof covers the glue logic of ``yl_toe`` with their outputs free
       and equal on both sides.

Mutant 58 is proved in partitions. abc pdr proves from reset the eight
partitions that hold the counter, the pointer and the output registers. The
other partitions are the same logic on both sides and are proved by yosys
``sat`` induction or, for the header words, by abc pdr. The ring and prefetch
arrays are mapped to registers first, because eqy would otherwise compare the
read addresses of the ring memory, which differ while no word is valid.
