# Yellowlegs-TOE

Yellowlegs-TOE is a 32-session IPv4 TCP order-entry engine for one 25 Gb/s
Ethernet port, written in synthesizable SystemVerilog for one clock of
390.625 MHz, constrained at 425 MHz on ASAP7. It opens each session actively,
keeps every session's TCP state in flops, sends ordinary orders written over
AXI4-Stream, keeps every committed byte in a 128 KiB retransmit buffer on
ASAP7 SRAM macros until it is acknowledged, and delivers the exchange's
in-order payload on a second AXI4-Stream. The speculative order path (arm,
bind, commit, cancel) is specified in `doc/interface.rst` but not built yet;
see the known issues.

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
  with a partial last word, /T/ placement and a deficit idle count of 0 to 7.
  An abort ending (complemented FCS and /E/) is built and unit-tested.
- 25GMII receive with /S/ in lane 0 or 4, realignment, FCS check, /E/, runt
  and over-length detection.
- Receive parsing of Ethernet, one 802.1Q tag, IPv4 with options skipped and
  its header checksum, fragments dropped, the TCP checksum bounded by the IPv4
  total length, MSS and window-scale options on the SYN-ACK, a single-cycle
  32-entry 4-tuple match, and drop counters by reason.
- Active open with MSS and window scale, ESTABLISHED, FIN in both directions
  through TIME_WAIT, RST with the RFC 5961 checks, 32-bit wrapping ACK and
  window arithmetic, RFC 5681 duplicate ACKs, and an immediate duplicate ACK
  for an out-of-order segment.
- A 4 KiB bank and a 32-record ring per session, with line read-modify-write,
  free space counted from the oldest unreclaimed record, a background reclaim
  engine, and the RTO timer with backoff, retry limit, go-back retransmission,
  fast retransmit on the third duplicate ACK, the window probe and TIME_WAIT.
- A scheduler with retransmit, new-data and control classes, round-robin
  within a class, aging, and a per-session in-flight mask, arbitrating ahead
  of each frame boundary so back-to-back frames leave no idle word beyond the
  gap.
- A frame builder that makes each session's header template at OPEN with
  precomputed partial sums and builds data, SYN, FIN, RST, ACK and probe
  frames without rereading the payload for a sum.
- AXI4-Lite register file with a C header (`sw/yl_toe_regs.h`), an order
  ingress that decides each packet at its first beat, a payload egress that
  marks each segment good or bad on its last beat, and a lossless event queue.

## Running

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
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
| `make mutants` | applies each enabled row of `dv/mutants/mutants.csv` to a copy and runs its testbench |
| `make coverage` | runs every test with Verilator line and branch coverage and checks 90% of the RTL's lines and branches and every cover point of the test plan (not in CI) |
| `make formal` | runs the SymbiYosys proofs in `dv/formal` (not in CI) |
| `make model` | runs the Murphi models in `model/` (needs rumur, not in CI) |
| `make synth` | ASAP7 synthesis and timing at both corners (needs the OpenROAD flow, not in CI) |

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
| last FCS byte of an ACK to the updated window in the scheduler's request register | at most 6 cycles | 5 to 6 cycles | `make test` (`top/ack_latency`) |
| minimum-size frames received back to back | line rate | one frame every 10.5 cycles, none lost | `make test` (`top/rx_b2b`) |
| idle beyond the gap between back-to-back transmitted frames | none | 0 lanes over 118 gaps | `make test` (`top/tx_b2b`) |
| receive latency, last FCS byte to the parser | at most 3 cycles | 3 cycles | `make test` (`unit/mac`) |
| commit to /S/, bind to wire, cancel window, busy-port commit | see `doc/interface.rst` | not measured, speculative path not built | |
| clock, 425 MHz (2.353 ns) at the slow corner, before placement | no negative slack | setup +275 ps (WC), +1348 ps (BC); hold -19 ps (WC) on 81 input-to-flop paths | `make synth` |
| size | | 333,586 cells, 39,426 flip-flops, 43 memory macros, 91,403 um2 | `make synth` |

Synthesis timed data pins only, before placement and without wire load, so
routed slack will be lower. `make pnr` does not exist yet.

## Known issues

Each line is a failing case, a missed target or a feature not yet built.

- The speculative path is not built. An ARM is refused with the first reason
  of the specified order that applies (no template can become valid),
  and BIND, COMMIT and CANCEL are refused as not armed. Template register
  writes end with OKAY but are not stored. The armed class, port
  reservation, late-field mux, fixup, cancel, capture and speculative commit
  do not exist, and the four strategy-port targets are not measured. Review
  findings DR-1, DR-5, DR-7 (the disarm), DR-9, DR-12, DR-13, DR-14, R-4 and
  R-6 are open, and the speculative corner cases of the requirements are
  planned tests only (`doc/verification.rst`).
- A received segment whose payload overflows the egress FIFO after the parser
  sampled the overflow flag is delivered with `tuser` low but is still
  acknowledged, so the application loses it. This is a data loss case.
- After a kill, the scheduler can pop one retransmission from a one-cycle-old
  copy of the retransmit offer, so one retransmitted segment can follow the
  RST.
- `yl_tcp_state` does not answer an unacceptable ACK in SYN_SENT with an RST,
  does not restart TIME_WAIT on a repeated FIN, and requests a window probe
  on a probe expiry without checking the probe condition again
  (`doc/tcp.rst`).
- An OPEN is not refused while an RST of the session is still waiting to be
  sent.
- The probe timer does not start after an ARM refused for window, because no
  ARM can be accepted yet.
- Order packets of one session leave about 5 idle cycles between them.
  Packets of different sessions are taken at one beat a cycle.
- The Murphi model of the `yl_tcp_state` event pipeline does not finish
  within five minutes (about 0.89 million states without a violation when
  stopped). The exchange model finishes only cut to one order and one peer
  segment, and checks deadlock freedom but not liveness (`doc/model.rst`).
- The directed test for the exchange model's lost-RST case is planned, not
  written.
- Mutants 18 and 30 in `yl_rtx_timers` survive. Both look equivalent, but no
  test or eqy proof shows it and the two waivers are used, so the rows of
  `yl_rtx_timers` are not in `make mutants`.
- `make coverage`, `make formal` and `make pnr` do not exist yet. A
  SymbiYosys proof of bounded scheduler blocking at two sessions
  (`dv/unit/tx/formal`) passed to depth 45 when run by hand and is not in CI.
- Synthesis shows 40 to 49 cell levels from the receive event and the send
  note into `yl_tcp_state`, and a unit-level placed run of `yl_rx_parse`
  missed 425 MHz by 290 ps on the 4-tuple match. Both are likely routed
  failures.
- Hold fails by up to 19 ps before placement on input-to-flop paths with a
  minimum input delay of 0.
