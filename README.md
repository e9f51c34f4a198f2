# Yellowlegs-TOE

Yellowlegs-TOE is a 32-session IPv4 TCP order-entry engine for one 25 Gb/s
Ethernet port, written in synthesizable SystemVerilog for one clock of
390.625 MHz, constrained at 425 MHz on ASAP7. It opens each session actively,
keeps every session's TCP state in flops, sends pre-armed speculative order
frames whose price and quantity are bound while the frame is already on the
wire, sends ordinary orders written over AXI4-Stream, keeps every committed
byte in a 128 KiB retransmit buffer on ASAP7 SRAM macros until it is
acknowledged, and delivers the exchange's in-order payload on a second
AXI4-Stream.

```
                  +-------------------------------------------------------------+
  AXI4-Lite ----->|  yl_host: registers, order ingress, payload egress, events   |----> event stream
  orders ------->|                                                              |----> received payload
                  +------+-----------------------+-----------------------+-------+
                         | beats, commits        | config, commands      ^ verdicts
                         v                       v                       |
                  +-------------+  snd_una  +--------------+  events +---+----------+
                  |   yl_rtx    |<----------| yl_tcp_state |<--------| yl_rx_parse  |
                  | banks,      |  records  | state, ACKs, |         | IPv4, TCP,   |
                  | records,    |---------->| windows      |         | 4-tuple match|
                  | timers      |           +------+-------+         +------+-------+
                  +------+------+                  | eligibility          ^
                         | payload lines           v                      |
  strategy ----->+-------------+   grant    +--------------+        +-------------+
                 | yl_spec_tx  |<-----------| yl_tx_sched  |        |  yl_mac_rx  |<---- 25GMII rx
                 | frame       |            | classes,     |        |  FCS, align |
                 | builder     |            | round-robin  |        +-------------+
                 +------+------+            +--------------+
                        | words
                        v
                 +-------------+
                 |  yl_mac_tx  |----> 25GMII tx
                 |  CRC, gap   |
                 +-------------+
```

## Features

- 25GMII transmit with /S/ in lane 0, padding, CRC-32 over 64 bits a cycle
  with a partial last word, /T/ placement, a deficit idle count of 0 to 7,
  the late merge of bound fields and the fixup word ahead of the CRC, and the
  abort ending (complemented FCS and /E/) for a cancelled frame.
- 25GMII receive with /S/ in lane 0 or 4, realignment, FCS check, /E/, runt
  and over-length detection.
- Receive parsing of Ethernet, one 802.1Q tag, IPv4 with options skipped and
  its header checksum, fragments dropped, the TCP checksum bounded by the IPv4
  total length, MSS and window-scale options on the SYN-ACK, a 32-entry
  4-tuple match with one lookup per frame, compared half by half as the words
  arrive, and drop counters by reason.
- Active open with MSS and window scale, ESTABLISHED, FIN in both directions
  through TIME_WAIT, RST with the RFC 5961 checks, 32-bit wrapping ACK and
  window arithmetic, RFC 5681 duplicate ACKs, and an immediate duplicate ACK
  for an out-of-order segment.
- A 4 KiB bank and a 32-record ring per session, with line read-modify-write,
  free space counted from the oldest unreclaimed record, a background reclaim
  engine, and the RTO timer with backoff, retry limit, go-back retransmission,
  fast retransmit on the third duplicate ACK, the window probe and TIME_WAIT.
- A scheduler with the armed class above retransmit, new-data and control
  classes, port reservation, round-robin within a class, aging, and a
  per-session in-flight mask, arbitrating ahead of each frame boundary so
  back-to-back frames leave no idle word beyond the gap.
- The speculative path: 16 order templates of up to 256 bytes with up to four
  late fields each and stored payload sums, arm checks with every refusal
  reason, a staged frame that starts two cycles after the commit, a late-field
  byte mux fed straight from the bind, the ones' complement fixup word,
  cancel, withdrawal and abort, capture of the sent payload into the
  session's bank, and the commit point where the sequence space advances.
- A frame builder that makes each session's header template at OPEN with
  precomputed partial sums and builds data, SYN, FIN, RST, ACK and probe
  frames without rereading the payload for a sum.
- AXI4-Lite register file with per-session setup (4-tuple, next-hop MAC,
  802.1Q tag, MSS, window scale, ISS), counters by drop and refusal reason and
  a C header (`sw/yl_toe_regs.h`) that a test compares with the register
  package, an order ingress that decides each packet at its first beat, a
  payload egress that takes a segment only when all of it fits and marks it
  good or bad on its last beat, and a lossless event queue that merges
  repeats with a saturating count and drains in life-cycle order.

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with
yices, bitwuzla and abc, eqy, Python 3 with scapy, and tshark. ccache is
used when it is installed. On Debian, tshark and ccache come from apt and
scapy from pip:

```
apt-get install -y tshark ccache
python3 -m pip install scapy
```

CI runs `.ci/run`, which installs tshark, ccache and scapy and then runs the
test command:

```
make lint elab test coverage formal mutants
```

Each stage prints `<stage> done in <seconds> s` when it ends, and `.ci/run`
then prints the total time and a closing line with the passed and failed
counts of the tests, proofs and mutants. The test, formal and mutant stages
start as many jobs at once as there are cores, and each mutant builds and
runs its tests on two. To use fewer, set `JOBS` (for example `make test
JOBS=2`).

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/yl_toe.f`, waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, multiply driven or undriven net, and slang and Verilator with `SYNTHESIS` defined fail on a variable, net or bit that synthesis leaves undriven |
| `make test` | builds every testbench under `dv/` with coverage and assertions on and runs its tests on fixed seeds, as many at once as there are cores |
| `make coverage` | runs `make test` first (once, when both are named in one `make` command), merges its coverage data and checks 90% of the RTL's lines and branches and every cover point of the test plan |
| `make formal` | runs the SymbiYosys proofs in `dv/formal`, as many at once as there are cores |
| `make mutants` | applies each enabled row of `dv/mutants/mutants.csv` to a copy and runs its testbench, and the eqy proof of a listed equivalent survivor |
| `make mutant-proofs` | runs the eqy proofs of the surviving mutants listed in `dv/mutants/equivalent.txt` |
| `make model` | runs the Murphi models in `model/` (needs rumur, not in CI) |
| `make synth` | ASAP7 synthesis of the whole design and timing at both corners (needs the OpenROAD flow, not in CI) |
| `make unit_place UNIT=<unit>` | places one unit at 32 sessions (`yl_tcp_state` and `yl_rtx_banks` at `UNIT_SESSIONS`, 8 unless set) on 3 cores and reports its WC setup slack after global placement, working in `UNIT_WORK` (default `/tmp/yl_unit/<unit>`) (not in CI) |
| `make pnr` | layout sign-off: takes all 17 units one at a time through the OpenROAD flow to detailed route from `syn/unit/config.mk` and `syn/unit/unit.sdc`, `yl_tcp_state` and `yl_rtx_banks` at 8 sessions, checks routed nets, router DRC, the reports and setup and hold slack at WC and BC, then runs `make gate`, so run `make synth` and `make pnr_top` first; a `PNR_UNITS` that leaves out a unit makes a partial run, which fails (not in CI) |
| `make pnr_top` | takes the whole top with `TOP_SESSIONS` sessions (2 by default) through the same flow and checks, from `syn/top/config.mk` and `syn/constraint.sdc` (not in CI) |
| `make gate` | simulates the routed `yl_mac_tx` and the synthesized top in Icarus from an unknown state, then runs one session through the RTL and through the reduced top's netlist; needs Icarus Verilog and the netlists of `make synth`, `make pnr` (for `yl_mac_tx`) and `make pnr_top` or its synthesis (not in CI) |

The synthesis and layout targets need the OpenROAD flow scripts with the
ASAP7 platform. Set `FLOW_HOME` to the flow folder (the one that holds
`Makefile` and `platforms/asap7`) before you run them.

## Documents

The user guide starts at `doc/index.rst`.

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, frames, strategy port, streams, events, requests that meet |
| `doc/registers.rst` | register map |
| `doc/tcp.rst` | the TCP subset |
| `doc/units.rst` | interfaces between the units |
| `doc/mac.rst`, `doc/rx_parse.rst`, `doc/tcp_state.rst`, `doc/rtx.rst`, `doc/tx.rst` | unit guides |
| `doc/model.rst` | the Murphi models |
| `doc/verification.rst` | test plan, formal proofs and how each target is measured |
| `doc/synthesis.rst` | synthesis, layout and gate-level runs |
| `doc/design_review.rst` | design review findings and their tests |

## Measured results

This tree is release 1.0 with fixes to the send port, and the ID register
still reads 0x594C0100 (block code 0x594C, version 1.0), which `unit/regs`
and `unit/host` check. The figures are of the RTL of this tree, except where
a row names another commit. Layout is not closed: `make pnr` does not pass
and the whole top is not laid out (see known issues).

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| commit to /S/ with the port reserved, over random traffic | at most 2 cycles | 2 cycles for every commit (92 in `commit_to_start`, and every commit of `spec_random_a` to `_e`) | `make test` (`top/commit_to_start`, `top/spec_random_a` to `_e`) |
| a bind to its bytes on the wire | at most 2 cycles | 2 cycles for 342 binds at their deadline, fields in the fixup's word included | `make test` (`top/bind_to_wire`) |
| cancel honored | up to the cycle before the last payload word | honored from 22 cycles to 1 cycle before it (32 cases), refused in its cycle (5 cases) | `make test` (`top/cancel_window`) |
| commit to /S/ on a busy port | longest frame in words plus 3 | 194 cycles behind a 191-word frame with /T/ in lane 6 and the deficit at its limit | `make test` (`top/busy_port_commit`) |
| last FCS byte of an ACK to the updated window in the scheduler's request register | at most 6 cycles | 5 to 6 cycles under random traffic, at most 6 after the last of five back-to-back ACKs of one session and after two sessions' ACKs back to back | `make test` (`top/ack_latency`, `top/ack_b2b_window`, `top/ack_meets_requests`) |
| speculative corner cases reached in random runs | each case reached | every case of the test plan reached on each of five seeds, all of them by round 28 to 41 of 120 | `make test` (`top/spec_random_a` to `_e`) |
| a kill from two cycles before to three cycles after the commit point | the peer accepts the RST | accepted in every case, the frame aborted with the kill before the commit point and committed otherwise, the kill cycle shown in the same run by the abort word or by an ARM checked after the commit point | `make test` (`top/kill_commit_point_abort`, `top/kill_commit_point_retry_limit`, `top/rst_commit_point_boundary`) |
| order room during a go-back | follows the ACKs | the order after an ACK that frees room is taken | `make test` (`top/order_room_during_go_back`, `unit/rtx/goback_room`) |
| every byte delivered once and in order through a lossy peer | no loss, duplicate or reorder | 3 seeds, 4 to 7 sessions, with frames lost, duplicated and reordered, resends and window probes | `make test` (`top/peer_lossy_a` to `_c`) |
| minimum-size frames received back to back | line rate | one frame every 10.5 cycles, none lost | `make test` (`top/rx_b2b`) |
| idle beyond the gap between back-to-back transmitted frames | none | 0 lanes over 118 gaps | `make test` (`top/tx_b2b`) |
| order packets taken, one session back to back and sessions alternating | one beat a cycle | 1.000 at the ingress alone and at the top (495 beats in 495 cycles, 1682 in 1682) | `make test` (`unit/host/ingress_rate`, `top/order_throughput_*`) |
| order packets taken while the session's bank is read for transmit | one beat a cycle | 1.000 | `make test` (`unit/rtx/read_load`) |
| receive latency, last FCS byte to the parser | at most 3 cycles | 3 cycles | `make test` (`unit/mac`) |
| unit and top-level tests | all pass | 228 passed, 0 failed, none listed as a known failure | `make test` |
| line and branch coverage of the RTL, and the test plan's cover points | 90% each, every cover point | 99.2% of lines and 99.2% of branches over 228 tests, 21 of 21 cover points hit | `make coverage` |
| invariants 1 and 4 and bounded scheduler blocking at two sessions | proved | invariants 1 and 4 unbounded by k-induction; scheduler ownership and reservation unbounded by abc pdr; every class bound and the per-session bounds, counted over consecutive eligible decisions, unbounded by k-induction at two and at three sessions, with the pure-ACK release free; 5 proofs, 83 s for the longest (`tx_sched`) in a `.ci/run` on two cores | `make formal` |
| one-line RTL faults caught | every enabled row killed, proved equivalent or waived with a reason; every RTL file with logic has two enabled rows, one in control where it has a control line | all 82 rows run: 71 killed, 9 proved equivalent by eqy (18, 30, 42, 44, 55, 57, 58, 67, 71), 2 waived (16, 22), no listed survivor; every RTL file with logic has two enabled rows, and one in control where it has a control line | `make mutants` |
| `.ci/run` from a clean clone with an empty HOME on two cores | under 60 minutes, aiming at half an hour | 48 minutes (48 min 29 s) on commit d9ef821, passing: tests 13 min, formal 2 min, mutants 33 min, with the other cores of the machine idle | `.ci/run` under `taskset -c 0,1` |
| clock, 425 MHz (2.353 ns), whole design before placement | no negative slack | setup +459.5 ps (WC, `strat_value_i` into `fix_q` of `yl_spec_late`), +1195.2 ps (BC); hold -18.9 ps on 81 endpoints (WC) and -10.0 ps on 209 (BC), input-to-flop paths before hold repair | `make synth` |
| size at 32 sessions | | 453,934 cells, 53,770 flip-flops (34,378 with reset), 45 memory macros, 110,521 µm² | `make synth` |
| units at 32 sessions, setup after global placement | no negative slack at WC | `yl_mac_tx` +918.2 ps, `yl_mac_rx` +1121.0 ps, `yl_rx_parse` +261.4 ps, `yl_tx_sched` +239.4 ps, `yl_rtx_records` +605.8 ps, `yl_rtx_timers` +179.7 ps, `yl_spec_late` +140.8 ps, `yl_tcp_state` +145.0 ps, `yl_spec_build` +769.8 ps, `yl_spec_tpl` +920.5 ps, `yl_spec_arm` +210.3 ps, `yl_host_ingress` +362.5 ps, `yl_host_egress` +1154.5 ps, `yl_host_events` +603.7 ps, `yl_spec_hdr` +913.7 ps, `yl_host_regs` +436.3 ps; `yl_rtx_banks` -1262.1 ps (see known issues) | `make unit_place` |
| `yl_mac_tx` and `yl_mac_rx` alone, routed, port budget on `clk_io` | every net routed, no router DRC, no negative slack at WC and BC | not met: `yl_mac_tx` 4,962 nets, 0 DRC, setup +874.5 / +1348.1 ps, hold +35.5 / -14.7 ps (WC / BC); `yl_mac_rx` 4,955 nets, 0 DRC, setup +1054.7 / +1601.2 ps, hold +10.8 / -15.0 ps; hold fails at BC on flop-to-output paths | `make pnr` |
| `yl_mac_tx` and `yl_mac_rx` alone, routed (older RTL, port budget on the ideal clock) | as above | `yl_mac_tx`: 5,338 nets, 0 DRC, setup +1033.5 / +1294.5 ps, hold +25.9 / +7.5 ps (WC / BC); `yl_mac_rx`: 5,363 nets, 0 DRC, setup +891.9 / +1666.3 ps, hold +38.2 / +5.8 ps | `make pnr` |
| `yl_spec_late` alone, routed | as above | not met: 22,528 cells, 23,394 nets routed, 0 DRC, setup +105.5 / +976.5 ps, hold +29.7 / -7.4 ps (WC / BC); hold fails at BC on flop-to-output paths | `make pnr` |
| whole top at 2 sessions, routed | as above | not reached: 163,736 cells after synthesis at 2 sessions, and 121,883 with every entry count lowered in a scratch copy, against about 40,000 that route here | `make pnr_top` (`TOP_SESSIONS=2`) |
| one session through the synthesized top at 2 sessions in Icarus from an unknown state | one top-level test passes | fails on release 1.0 (commit d4d24bd), not run on this tree: open, a 40-byte order, an armed frame bound and committed and a second one cancelled all go out as expected, but six bits of the order's TCP checksum are unknown, from X pessimism at the unreset payload sum accumulator of `yl_host_ingress` (forced to 0 or to 1, the run passes every check); passed on commit ead7298 | `make gate` (`gate_check.py session`) |
| routed `yl_mac_tx` and the synthesized top at 32 sessions in Icarus (older RTL) | every control output known after reset, one test passes | known in every cycle after reset; 8 frames of 8 to 1514 bytes through `yl_mac_tx`; ID read and register writes read back on the top | `make gate` |

`doc/synthesis.rst` names the commit of each unit placement. Synthesis times
data pins only, before placement and without wire load.

## Known issues

Each line is a failing case, a missed target or a feature not yet built.

- `make pnr` does not pass. It takes all 17 units, `yl_tcp_state` and
  `yl_rtx_banks` at 8 sessions. `yl_spec_late`, `yl_mac_tx` and
  `yl_mac_rx`, routed at 32 sessions with the port budget on `clk_io`, have
  every net routed and 0 DRC, and meet setup and WC hold, but fail hold at BC
  on flop-to-output paths by 7.4 ps, 14.7 ps and 15.0 ps, because the BC
  clock tree reaches the output flops up to 30 ps before the 150 ps that the
  SDC gives `clk_io` at both corners. The other 14 units have not been
  routed, so the layout sign-off has never been run whole. The logic of
  `yl_toe` and `yl_spec_tx` between the units is laid out only in the whole
  top, which has not been laid out.
- The whole top is not laid out at any session count, after two attempts. At
  2 sessions it synthesizes to 163,736 cells, and to 121,883 with the writer
  queues, the commit queue, the receive event FIFO, the templates and the
  egress ring cut down in a scratch copy, about three times what routes in
  24 GB here. The bank writers, the speculative path and the receive parser
  make up most of it and do not shrink with the session count
  (`doc/synthesis.rst`).
- `yl_rtx_banks` misses setup at WC after global placement at 32 sessions by
  1262.1 ps (total -134,229 ps), on paths from the capture writer's `done_o`
  through select buffer trees into the write data pins of the bank macros,
  whose last gate drives a long wire with about 1 ns of slew. The run stops
  before the flow's resizing step, and the unit has been placed once.
- `yl_tcp_state` meets setup after global placement at 32 sessions by
  +145.0 ps on a congested die (routing congestion 1.063 at the end of global
  placement), and has not been routed.
- The SDC gives the clock tree 150 ps of insertion delay at both corners.
  The tree built for `yl_spec_late` has 190 to 229 ps at WC and 120 to 150
  ps at BC, so input-to-flop hold at WC is met with buffers that make up the
  difference, and at BC inputs get up to 30 ps of credit that a neighbour on
  the same tree would not give.
- Hold fails in `make synth`, before placement, by up to 18.9 ps (WC) and
  10.0 ps (BC) on input-to-flop paths, left to the layout flow's hold
  repair.
- The session test at gate level fails on the synthesized top of this
  release at 2 sessions. Six bits of the order frame's TCP checksum are
  unknown in Icarus, because `acc_q` of `yl_host_ingress` has no reset and
  the netlist selects the first beat's zero with that register's own bit.
  The RTL never uses the old value, and with the register forced to 0 or 1
  the run passes, so this is X pessimism, but the check fails. The test runs
  on the synthesized top, not a routed one, and Icarus checks no assertion.
- A session's new data has no waiting bound counted over every decision in
  which it is eligible, because its own retransmissions outrank it (review
  finding C-22). The proved bounds count consecutive eligible decisions.
  They are proved with `AgeLimit` 2 (the RTL uses 4) and frames of at most 8
  cycles, and the harness never reopens a killed session.
- `yl_tcp_check` has no control line since its compare stage reads a
  registered fetch, so its two mutant rows are datapath rows. The control
  class of a row is a text rule, and rows 56, 81 and 88 count as control but
  change a checksum or CRC datapath, so `yl_crc32_pkg` and `yl_pkg` have no
  row that changes a decision.
- Mutant 67 is proved equivalent only with `frame_ack_o` held at zero before
  the first frame start, because nothing samples it there. Mutant 30 is
  proved equivalent only under the state owner's guarantee for the two
  cycles after an OPEN, and both timer proofs run at two sessions. Mutant 58
  is proved with the builder's word counter and pointer free at power-up,
  and mutant 71 with the units below `yl_toe` read as black boxes.
- The reclaim hold that lets order room follow the ACKs during a go-back
  puts a 32:1 multiplexer and a 6-bit compare ahead of the reclaim pick,
  across `yl_rtx_timers` and `yl_rtx_records`. It has +590.1 ps in
  `make synth`, before placement, and no layout times it whole. The two
  placed halves add up to +3.4 ps at WC without the wire between the units
  (Synthesis and layout, Reclaim hold path).
- In the kill tests at the commit point, a kill meant for the commit point
  or the cycle after it is only known to lie in one of those two cycles,
  because no port shows the kill cycle of a frame that completes more
  exactly. Kills two or more cycles either side are placed exactly.
- The ACK target is read from the scheduler's request register inside the
  block, because no port shows the window the scheduler uses.
- `.ci/run` takes 48 minutes on two cores, inside the 60-minute limit but
  not the half hour aimed at. `make mutants` takes 33 of them, because each
  of the 82 rows builds its testbench in its own copy. One build per
  testbench with the fault chosen at run time would shorten it.
- The pipeline Murphi model covers one session and leaves out the peer's
  FIN, more than one committed byte, the window update rule, duplicate ACKs
  and probes. The exchange model finishes only cut to one order and one peer
  segment, and checks deadlock freedom but not liveness (`doc/model.rst`).
  Neither was run again after the state unit's fetch stage replaced its
  compare stage, whose cycle order the fetch stage keeps.
- A template write takes about 24 cycles before its response, because the
  stored sums are recomputed from the whole template.
- The TCP analysis of the eight reset tests (`reset_mid_traffic` and the
  seven `reset_*` variants) and of `first_cycle_after_reset` allows the
  retransmission, out_of_order and reused_ports flags, and lost_segment and
  spurious_retransmission in `first_cycle_after_reset`, because each capture
  spans a reset after which the sessions reopen with the same ISS on the same
  ports, and the check cannot tell where the reset was
  (`dv/top/tcp_analysis_allowed.txt`).
- The lossy-peer tests fail on seed offsets that `make test` does not run.
  Each of `peer_lossy_a`, `_b` and `_c` was run at the 39 offsets 401 to 413,
  502 to 514 and 603 to 615, and 21 of the 117 runs fail (commit 9a1d604).
  Read from the logs, the captures and the specification, the first error of
  each is a fault of the test side: the session model expects order room as soon as
  an ACK ends, while a resend on the wire or a running walk still holds the
  head record (a 504, a 513, b 404, b 610, c 510, c 513); it never clears the
  duplicate ACK count at an RTO expiry (b 412, b 609) and keeps a fast
  retransmit allowance that no resend used (b 611); it measures an RTO from
  the first send of a segment, not from the last ACK, for a go-back that
  waited behind another session's walk (b 405, b 510); it expects a resend
  for every RETRANSMIT event (a 612); the random strategy issues no request
  (a 507, c 406, c 506, c 612); the test's allowed capture flags lack
  partial_ack (c 410, c 502, c 507); and tshark decodes a 7-byte order payload
  on port 9000 as a malformed S101 message (c 514). In c 614 the model
  ends a go-back at an ACK that reached the session in the cycle of its RTO
  expiry, while the engine skips the covered segments and resends the next
  one, as `doc/tcp.rst` gives. Run a 513 also sends a pure ACK 5 cycles past
  the session model's deadline, after an ACK that covered a whole go-back,
  which has not been diagnosed.
- The scoreboard excuses a pure ACK that repeats the last ACK with nothing
  owed if the session holds an ACK credit, and a credit is left by most
  pure ACKs that answer a segment on a busy port and never expires
  (`check_pure_ack` in `dv/top/tb_toe_env_pkg.sv`). A random test can
  therefore pass with one unasked pure ACK per credit. Sessions that a test
  checks itself skip this check (review finding C-54).
- The specification gives no cycle, relative to `tick_i`, at which a
  TIME_WAIT expiry lowers the session's requests, nor the delay from a state
  change to its event on `evt_*`. `top/fin_acked_during_go_back` therefore
  accepts either outcome for a pure ACK of the peer's FIN that starts
  between three cycles after the earliest tick that can end TIME_WAIT and
  three cycles after the CLOSED event, so a pure ACK sent from a CLOSED
  session in that window passes the test.
- One walk engine serves the go-backs of every session in turn, and a
  session whose offered resend waits because a speculative frame of the
  session is armed holds it until COMMIT, CANCEL or a kill. The go-backs of
  every other session wait as long, and nothing in the block bounds that
  wait (review finding C-57). A go-back with only the FIN to resend does not
  wait.
- With `RTO_MAX` shorter than a go-back of the session, the next expiry can
  start a go-back before the FIN of the last one is decided, and the FIN
  resend then waits for that go-back too, up to the retry limit (review
  finding C-58).
- The scoreboard reports a window probe while the next segment fits the
  window even when an ARM refused with `REFUSE_WINDOW` still stands, which
  `doc/tcp.rst` allows, so `top/no_probe_with_data_outstanding` sweeps its
  orders only up to 15 cycles before the probe expiry.
- In SYN_SENT, a second unacceptable ACK whose event is applied in the
  cycle of the RST answer's decision or the cycle before gets no RST of its
  own, because it is merged into the answer to the first, which carries the
  first ACK's value (review finding C-49).
- The scheduler proof lowers a control or data request only at its note, so
  the withdrawal of a SYN, FIN, probe or pure ACK no longer requested, of
  data whose request fell, and the check of a pick's request at the decision
  are checked in simulation only (review finding C-51).
- The run time of the `tx_sched` proof depends on the netlist's shape more
  than its size. It took 83 s in the `.ci/run` of this tree and 37 to
  132 s in earlier runs of the same scheduler RTL, against its 600 s
  limit, and rewriting the scheduler's covered-resend compare with the
  package's `seq_le`, which is the same logic, made it time out.
