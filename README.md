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
yices, bitwuzla and abc, eqy, Python 3 with scapy, and tshark. CI runs
`.ci/run`, which installs tshark and scapy and then runs the test command:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/yl_toe.f`, waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, multiply driven or undriven net |
| `make test` | builds every testbench under `dv/` and runs its tests on fixed seeds |
| `make formal` | runs the SymbiYosys proofs in `dv/formal` |
| `make mutants` | applies each enabled row of `dv/mutants/mutants.csv` to a copy and runs its testbench, and the eqy proof of a listed equivalent survivor |
| `make mutant-proofs` | runs the eqy proofs of the surviving mutants listed in `dv/mutants/equivalent.txt` |
| `make coverage` | runs every test again with Verilator line and branch coverage and checks 90% of the RTL's lines and branches and every cover point of the test plan |
| `make model` | runs the Murphi models in `model/` (needs rumur, not in CI) |
| `make synth` | ASAP7 synthesis of the whole design and timing at both corners (needs the OpenROAD flow, not in CI) |
| `make pnr` | takes the units of `PNR_UNITS` one at a time through the OpenROAD flow to detailed route from `syn/unit/config.mk` and `syn/unit/unit.sdc`, checks routed nets, router DRC and setup and hold slack at WC and BC, then runs `make gate` (not in CI) |
| `make pnr_top` | takes the whole top with `TOP_SESSIONS` sessions (2 by default) through the same flow and checks, from `syn/top/config.mk` and `syn/constraint.sdc` (not in CI) |
| `make gate` | simulates the routed `yl_mac_tx` and the synthesized top in Icarus from an unknown state, then runs one session through the RTL and through the reduced top's netlist (not in CI) |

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

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| commit to /S/ with the port reserved, over random traffic | at most 2 cycles | 2 cycles for every commit (92 in `commit_to_start`, and every commit of `spec_random_a` to `_c`) | `make test` (`top/commit_to_start`, `top/spec_random_a`) |
| a bind to its bytes on the wire | at most 2 cycles | 2 cycles for 342 binds at their deadline, fields in the fixup's word included | `make test` (`top/bind_to_wire`) |
| cancel honored | up to the cycle before the last payload word | honored from 22 cycles to 1 cycle before it (32 cases), refused in its cycle (5 cases) | `make test` (`top/cancel_window`) |
| commit to /S/ on a busy port | longest frame in words plus 3 | 194 cycles behind a 191-word frame with /T/ in lane 6 and the deficit at its limit | `make test` (`top/busy_port_commit`) |
| last FCS byte of an ACK to the updated window in the scheduler's request register | at most 6 cycles | 5 to 6 cycles | `make test` (`top/ack_latency`) |
| speculative corner cases reached in random runs | each case reached | every case of the test plan reached on each of three seeds, for example fixup sent as 0x0000 1 to 4 times and as 0xFFFF 4 to 7 times, a TCP checksum of 0x0000 2 to 4 times, every ARM refusal reason, a BIND too late 1 to 5 times, ABORT with the frame on the wire 1 to 3 times | `make test` (`top/spec_random_a` to `_c`) |
| every byte delivered once and in order through a lossy peer | no loss, duplicate or reorder | 3 seeds, 4 to 7 sessions, 24,940 to 44,910 bytes to the peer and 20,945 to 41,685 from it, with 10 to 80 frames lost, 12 to 31 duplicated, 9 to 48 reordered, 7 to 47 resends and 4 to 6 window probes | `make test` (`top/peer_lossy_a` to `_c`) |
| minimum-size frames received back to back | line rate | one frame every 10.5 cycles, none lost | `make test` (`top/rx_b2b`) |
| idle beyond the gap between back-to-back transmitted frames | none | 0 lanes over 118 gaps | `make test` (`top/tx_b2b`) |
| order packets taken, one session back to back | one beat a cycle | 1.000 at the ingress alone and at the top (495 beats in 495 cycles) | `make test` (`unit/host/ingress_rate`, `top/order_throughput_same_session`) |
| order packets taken, sessions alternating | one beat a cycle | 1.000 at the top (1682 beats in 1682 cycles) | `make test` (`top/order_throughput_alternating`) |
| order packets taken while the session's bank is read for transmit | one beat a cycle | 1.000 | `make test` (`unit/rtx/read_load`) |
| receive latency, last FCS byte to the parser | at most 3 cycles | 3 cycles | `make test` (`unit/mac`) |
| one-line RTL faults caught | every enabled row killed, proved equivalent or waived with a reason | 35 of 36 rows run: 31 killed, 2 proved equivalent by eqy (18, 30), 2 waived (16, 22); the rows of `yl_spec_late` are left out (see known issues) | `make mutants` |
| invariants 1 and 4 and the scheduler at two sessions | proved | invariant 1 and invariant 4 proved unbounded by k-induction, scheduler ownership and reservation proved unbounded by abc pdr, class and session waiting bounds proved to 34 cycles (2 min 26 s in all) | `make formal` |
| clock, 425 MHz (2.353 ns) at the slow corner, whole design before placement | no negative slack | setup +82.0 ps (WC, `strat_field_i` to the fixup register), +1022.4 ps (BC); hold -18.9 ps on 80 endpoints (WC) and -10.0 ps on 208 (BC), input-to-flop paths before hold repair | `make synth` |
| size | | 447,465 cells, 52,038 flip-flops, 45 memory macros, 108,830 um2 | `make synth` |
| `yl_mac_tx` alone, routed | every net routed, no router DRC, no negative slack at WC and BC | 5,338 nets routed, 0 DRC; setup +1033.5 ps (WC), +1294.5 ps (BC); hold +25.9 ps (WC), +7.5 ps (BC) | `make pnr` |
| `yl_mac_rx` alone, routed | as above | 5,363 nets routed, 0 DRC; setup +891.9 ps (WC), +1666.3 ps (BC); hold +38.2 ps (WC), +5.8 ps (BC) | `make pnr` |
| `yl_spec_late` alone, routed | as above | not reached: with the port budget on `clk_io`, hold met at clock tree synthesis (915 endpoints at -77.2 ps repaired by 584 hold buffers, +0.025 ps left, setup +181.3 ps), detailed route not finished in this round | `make pnr` |
| clock tree insertion delay of `yl_spec_late` against the SDC's 150 ps | | 189.9 to 229.1 ps (WC), 120.3 to 149.5 ps (BC) after clock tree synthesis | `make pnr` |
| whole top at 2 sessions, routed | every net routed, no router DRC, no negative slack at WC and BC | not reached: 162,347 cells after synthesis, the run ended in macro placement | `make pnr_top` (`TOP_SESSIONS=2`) |
| units at 32 sessions, setup after global placement | no negative slack at WC | `yl_mac_tx` +918.2 ps, `yl_mac_rx` +1121.0 ps, `yl_rx_parse` +261.4 ps, `yl_tx_sched` +249.2 ps, `yl_spec_late` +168.7 ps, `yl_rtx_records` +605.8 ps; `yl_rtx_timers` stopped at pin placement, the other units not placed (`doc/synthesis.rst`) | `make unit_place` |
| synthesized top from an unknown state in Icarus | every control output known after reset | known in every cycle after reset; ID read and two `LOCAL_MAC_LO` writes read back | `make gate` |
| routed `yl_mac_tx` in Icarus | one test passes | 8 frames of 8 to 1514 bytes with correct preamble, padding, FCS and /T/ | `make gate` |
| one session through the synthesized top at 2 sessions (162,347 cells) in Icarus from an unknown state | one top-level test passes | open, a 40-byte order sent and acknowledged, an armed frame bound, committed and acknowledged, a second one cancelled on the wire; 5 frames out, all checked against the session model and by the pcap checks, every control output known after reset; the same bytes in the same cycles as the RTL | `make gate` (`gate_check.py session`) |
| line and branch coverage of the RTL, and the test plan's cover points | 90% each, every cover point | 99.1% of lines and 99.4% of branches over 177 tests, 21 of 21 cover points hit | `make coverage` |

The figures of `make synth`, the routed `yl_mac_tx` and `yl_mac_rx` and the
first two gate-level rows are of the RTL as it was before the per-session
window scale, the probe after a window refusal, the merged line writes and the
pure-ACK release were added, and the routed units predate the virtual clock
`clk_io` (`doc/synthesis.rst`). The unit placements, the `yl_spec_late`
layout and the session test ran on commits ead7298 and 64e0580 of this
release. Synthesis timed data pins only, before placement and without wire
load. The deepest paths run from the send note and the compare stage into the
per-session registers of `yl_tcp_state`.

## Known issues

Each line is a failing case, a missed target or a feature not yet built.

- `make pnr` does not pass. `yl_mac_tx` and `yl_mac_rx` route with 0 DRC
  and no negative slack at WC and BC (older RTL and SDC). `yl_spec_late`
  now meets hold at clock tree synthesis with the port budget on the
  virtual clock `clk_io`, but its detailed route did not finish in this
  round.
- The SDC gives the clock tree 150 ps of insertion delay at both corners.
  The tree built for `yl_spec_late` has 190 to 229 ps at WC and 120 to
  150 ps at BC, so input-to-flop hold at WC is met with buffers that make up
  the 40 to 79 ps, and at BC inputs get up to 30 ps of credit that a
  neighbour on the same tree would not give.
- The whole top is not laid out at any session count. At 2 sessions it is
  162,347 cells after synthesis, about three times what routes in 24 GB,
  because the templates, the receive FIFO and the frame builder do not
  shrink with the session count. Its one `make pnr_top` run ended in macro
  placement.
- At 32 sessions only `yl_mac_tx`, `yl_mac_rx`, `yl_rx_parse`,
  `yl_tx_sched`, `yl_rtx_records` and `yl_spec_late` have been placed, all
  with positive WC setup slack. `yl_rtx_timers` stopped at pin placement (its config now
  spaces the pins one track apart, not run), and `yl_tcp_state`,
  `yl_rtx_banks`, `yl_spec_hdr`, `yl_spec_build`,
  `yl_spec_tpl`, `yl_spec_arm` and the four units of `yl_host` have not been
  placed. No unit but `yl_mac_tx` and `yl_mac_rx` is routed.
- The session test runs on the synthesized reduced top, not a routed one,
  and Icarus checks no assertion.
- `yl_tcp_state` is placed at 32 sessions (`make unit_place
  UNIT=yl_tcp_state`) but misses setup at WC after global placement by
  216.9 ps (total -175,186.1 ps) on a 246 µm die, and by 739.3 ps on the
  earlier 388 µm die. The compare stage, the injection context,
  the session fields, `ack_sent_q` and `avail_q` all fail, mostly on the
  32-way session multiplexers behind `rx_evt_valid_i` and `tx_note_i`, and
  the unit has not been re-pipelined (`doc/synthesis.rst`).
- Hold fails before placement by up to 18.9 ps (WC) and 10.0 ps (BC) on
  input-to-flop paths, left to the layout flow's hold repair.
- The waiting bounds of the scheduler are proved only to 34 cycles, which
  covers the class bound of the control class. The data class and the
  per-session bounds need more cycles than fit, and rest on the concurrent
  assertions of `yl_toe` in simulation. The formal harness ties the pure-ACK
  release of an armed session off, so that release is covered by simulation
  only.
- Mutant row 39 in `yl_spec_late` survives: its out-of-range loop write is
  dropped by the language, and eqy on the Yosys model does not prove it, so
  the rows of `yl_spec_late` are not in `make mutants`. Mutant 30 is proved
  equivalent only under the state owner's guarantee for the two cycles after
  an OPEN, and both timer proofs run at two sessions.
- While a go-back retransmission of a session is on the wire, that session's
  order room follows its oldest record, so orders can be dropped for room
  although the records they wait on are acknowledged.
- The random speculative test reaches some cases only once or twice a seed,
  because the draw favours a case that is still unreached only after round
  40, so a new seed may miss one.
- The pipeline Murphi model covers one session and leaves out the peer's
  FIN, more than one committed byte, the window update rule, duplicate ACKs
  and probes. The exchange model finishes only cut to one order and one peer
  segment, and checks deadlock freedom but not liveness (`doc/model.rst`).
- A template write takes about 24 cycles before its response, because the
  stored sums are recomputed from the whole template.
- The interface rules for a kill relative to `tick_i` and to a received
  RST, for a COMMIT at the reservation lapse and for a CANCEL in a kill
  cycle were derived from the RTL. Tests observe the kill at `n + 6` and
  the abort of a frame whose commit point is at `c + 6`, but none places a
  request exactly on the other boundaries these rules give.
