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
- AXI4-Lite register file with a C header (`sw/yl_toe_regs.h`), an order
  ingress that decides each packet at its first beat, a payload egress that
  takes a segment only when all of it fits and marks it good or bad on its
  last beat, and a lossless event queue.

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, eqy, Python 3 with
scapy, and tshark. CI runs `.ci/run`, which installs tshark and scapy and
then runs the test command:

```
make lint elab test mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/yl_toe.f`, waivers in `rtl/lint.vlt` |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, multiply driven or undriven net |
| `make test` | builds every testbench under `dv/` and runs its tests on fixed seeds |
| `make mutants` | applies each enabled row of `dv/mutants/mutants.csv` to a copy and runs its testbench, and the eqy proof of a listed equivalent survivor |
| `make mutant-proofs` | runs the eqy proofs of the surviving mutants listed in `dv/mutants/equivalent.txt` |
| `make coverage` | runs every test with Verilator line and branch coverage and checks 90% of the RTL's lines and branches and every cover point of the test plan (not in CI) |
| `make formal` | runs the SymbiYosys proofs in `dv/formal` (not in CI) |
| `make model` | runs the Murphi models in `model/` (needs rumur, not in CI) |
| `make synth` | ASAP7 synthesis and timing at both corners (needs the OpenROAD flow, not in CI) |
| `make unit_place UNIT=<unit>` | one unit alone through floorplan and global placement on ASAP7, with setup timing (not in CI) |

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, frames, strategy port, streams, events, requests that meet |
| `doc/registers.rst` | register map |
| `doc/tcp.rst` | the TCP subset |
| `doc/units.rst` | interfaces between the units |
| `doc/mac.rst`, `doc/rx_parse.rst`, `doc/tcp_state.rst`, `doc/rtx.rst`, `doc/tx.rst` | unit guides |
| `doc/model.rst` | the Murphi models |
| `doc/verification.rst` | test plan and how each target is measured |
| `doc/design_review.rst` | design review findings and their tests |

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| commit to /S/ with the port reserved, over random traffic | at most 2 cycles | 2 cycles for every commit (92 in `commit_to_start`, 24 to 48 in each other test) | `make test` (`top/commit_to_start`, `top/spec_random_a`) |
| a bind to its bytes on the wire | at most 2 cycles | 2 cycles for 342 binds at their deadline, fields in the fixup's word included | `make test` (`top/bind_to_wire`) |
| cancel honored | up to the cycle before the last payload word | honored from 22 cycles to 1 cycle before it (32 cases), refused in its cycle (5 cases) | `make test` (`top/cancel_window`) |
| commit to /S/ on a busy port | longest frame in words plus 3 | 194 cycles behind a 191-word frame with /T/ in lane 6 and the deficit at its limit | `make test` (`top/busy_port_commit`) |
| last FCS byte of an ACK to the updated window in the scheduler's request register | at most 6 cycles | 5 to 6 cycles | `make test` (`top/ack_latency`) |
| minimum-size frames received back to back | line rate | one frame every 10.5 cycles, none lost | `make test` (`top/rx_b2b`) |
| idle beyond the gap between back-to-back transmitted frames | none | 0 lanes over 118 gaps | `make test` (`top/tx_b2b`) |
| order packets taken, one session back to back | one beat a cycle | 1.000 at the ingress alone and at the top (495 beats in 495 cycles) | `make test` (`unit/host/ingress_rate`, `top/order_throughput_same_session`) |
| order packets taken, sessions alternating | one beat a cycle | 1.000 at the top (1682 beats in 1682 cycles) | `make test` (`top/order_throughput_alternating`) |
| receive latency, last FCS byte to the parser | at most 3 cycles | 3 cycles | `make test` (`unit/mac`) |
| `yl_rx_parse` alone at 425 MHz after global placement | no negative slack | setup +265 ps (WC) | `make unit_place UNIT=yl_rx_parse` |
| `yl_tcp_state` alone at 425 MHz after global placement | no negative slack | not reached: +248 ps at floorplan (before placement, on the RTL before the SYN_SENT answer); global placement of its 109,000 cells did not finish | `make unit_place UNIT=yl_tcp_state` |
| clock, 425 MHz (2.353 ns) at the slow corner, before placement | no negative slack | setup +79.7 ps (WC, `strat_field_i` to the fixup register), +1009 ps (BC); hold -18.9 ps (WC) and -10.0 ps (BC) on input-to-flop paths | `make synth` |
| size | | 428,646 cells, 49,057 flip-flops, 45 memory macros, 106,292 um2 | `make synth` |
| line and branch coverage of the RTL | 90% each | 99.1% of lines and 98.7% of branches over the 101 tests that passed in one run in mid-development; 3 cover points of the test plan missed | `make coverage` |

Synthesis timed data pins only, before placement and without wire load, so
routed slack will be lower. It ran on the RTL before the ingress line copies
and the SYN_SENT answer RST were added (`doc/synthesis.rst`). The deepest
paths, 38 to 44 cells with +340 ps, run from the send note and the compare
stage into the per-session registers of `yl_tcp_state`. `make pnr` does not exist yet.

## Known issues

Each line is a failing case, a missed target or a feature not yet built.

- The new unit test `unit/rtx/read_load` fails (listed in
  `dv/known_failures.txt`): while the session's own bank is read for a
  transmit in every other cycle, runs of short orders are taken at 0.966
  beats a cycle, because a line shared by two packets is written twice.
- The probe timer does not start after an ARM refused for window. The
  specification asks for it (`doc/tcp.rst`, probe timer) so that a window
  that cannot take a template is probed.
- `make formal` does not pass. The bounded-blocking proof of the scheduler
  with the armed class at two sessions passes to depth 30 and did not finish
  depth 45 within 40 to 60 minutes, which counts as a failure. Proofs of
  invariants 1 and 4 are not written. The target is not in CI.
- `make coverage` does not pass, because three cover points of the test plan
  (`tx TCP checksum 0x0000`, `event merged <code>`, `tx data resent` in a
  passing test) were not hit, and it has not been run on the final RTL. The
  target is not in CI.
- `make pnr` does not exist. The unit placement of `yl_tcp_state` did not
  reach a timing result in two attempts: the first stopped at IO placement
  because its 15,000 pins did not fit the die, and global placement of the
  second did not finish in the time available. The best figure is +248 ps
  worst setup slack at floorplan, before placement.
- Hold fails before placement by up to 18.9 ps on 81 (WC) and 10.0 ps on
  209 (BC) input-to-flop paths with a minimum input delay of 0, which the
  layout flow's hold repair must fix.
- Mutant row 39 in `yl_spec_late` survives: its out-of-range loop write is
  dropped by the language, and eqy on the Yosys model does not prove it, so
  the rows of `yl_spec_late` are not in `make mutants`. Mutant 30 is proved
  equivalent only under the state owner's guarantee for the two cycles after
  an OPEN, and both timer proofs run at two sessions.
- The top-level tests `rto_during_speculation` and `lost_rst_after_abort` are
  planned, not written (`unit/rtx` spec covers the RTO case at unit level).
  `spec_random` reaches peer RSTs while armed, on the wire and near the commit
  point, ABORT and CLOSE while armed, and orders to the armed session, but not
  an ABORT while the frame is on the wire, because its model does not yet
  accept the RST sequence number after a frame that commits inside the kill
  window. Each of its required cases is reached only 2 to 13 times on the two
  fixed seeds.
- `spec_random` does not reach a zero window opening during an arm, fixup
  results of 0x0000 and 0xFFFF, every arm refusal reason, or a bind too late.
  Directed tests reach each of them.
- The pipeline Murphi model covers one session and leaves out the peer's
  FIN, more than one committed byte, the window update rule, duplicate ACKs
  and probes. The exchange model finishes only cut to one order and one peer
  segment, and checks deadlock freedom but not liveness (`doc/model.rst`).
- A template write takes about 24 cycles before its response, because the
  stored sums are recomputed from the whole template.
- A disarm's ARM_REFUSED event waits behind refused-ARM events in a
  two-entry queue, so under an ARM refused in every cycle its wait is not
  bounded.
- While a session is armed its pure ACKs are held, also after the
  reservation has lapsed.
