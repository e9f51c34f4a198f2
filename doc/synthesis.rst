Synthesis and layout
====================

``yl_toe`` is synthesized at full size for ASAP7 with the stock OpenROAD flow
scripts and Yosys, and the netlist is timed with OpenSTA at the slow (WC) and
fast (BC) corners. The RAM wrappers instantiate the platform macros by shape
when ``YL_ASAP7`` is defined, so the netlist contains its memory macros in
place. The full design is too large to lay out on one machine, so the layout
is run unit by unit, with one config and one SDC for every unit and the two
largest units at fewer sessions, and on the whole top with fewer sessions.

You need Yosys with ``read_slang``, OpenSTA, OpenROAD, Icarus Verilog and the
OpenROAD flow scripts, with ``FLOW_HOME`` pointing to their ``flow`` folder.
None of these targets runs in CI.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - synthesizes the full design and times it at both corners
   * - ``make pnr``
     - the layout sign-off: takes every unit through the stock flow to
       detailed route and extraction, checks the routed figures, then runs
       ``make gate``
   * - ``make pnr_top``
     - takes the whole top with ``TOP_SESSIONS`` sessions (2 by default)
       through the same flow and checks
   * - ``make gate``
     - simulates the routed ``yl_mac_tx``, the synthesized top and the reduced
       top from an unknown state in Icarus, and runs one session through the
       reduced top
   * - ``make unit_place UNIT=<unit>``
     - places one unit and reports its setup timing after global placement

Structural check
----------------

``make elab``, which CI runs, reads the whole design with Yosys and
``read_slang`` (``syn/elab.tcl``), flattens it and fails on a latch, a
combinational loop, a multiply driven net or a net without a driver. An
indexed read beyond the end of an array is filled with x, and the front end
also turns a read of a variable that is never assigned into an x constant.
The netlist cannot tell the two apart, so the script sets every x to zero
before it looks for nets without a driver, and leaves undriven variables to
two front ends run with ``SYNTHESIS`` defined. A driver that only simulation
sees (under ``ifndef SYNTHESIS``) does not count.

.. list-table::
   :header-rows: 1

   * - Tool
     - Fails on
   * - slang with ``-Werror=unassigned-variable -Werror=undriven-net``
     - a variable never assigned, a net never driven
   * - Verilator ``--lint-only`` with UNDRIVEN alone enabled, waivers in
       ``rtl/lint.vlt``
     - the same, and the undriven bits of a variable or a struct field

Neither reports an unpacked array element that is never written. A missing
tool fails the check.

Synthesis
---------

``make synth`` runs the flow's ``synth`` step with ``syn/config.mk`` and then
``syn/timing.tcl`` in the flow's environment. Everything is written under
``build/syn``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``results/asap7/yl_toe/base/1_2_yosys.v``
     - netlist
   * - ``reports/asap7/yl_toe/base/synth_stat.txt``
     - cell count and area
   * - ``reports/asap7/yl_toe/base/synth_timing_*.rpt``
     - the 20 worst setup (WC) and hold (BC) paths in full
   * - ``timing.log``
     - slack per corner and the worst paths grouped by unit
   * - ``logs/asap7/yl_toe/base/1_2_yosys.log``
     - synthesis log

The settings below are in ``syn/common.mk``, which ``syn/config.mk``, the
unit config ``syn/unit/config.mk`` and the reduced-top config
``syn/top/config.mk`` all include.

.. list-table::
   :header-rows: 1

   * - Variable
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the same SystemVerilog front end as ``make lint`` and ``make elab``
   * - ``VERILOG_DEFINES``
     - ``-D YL_ASAP7 -D SYNTHESIS``
     - selects the macros in the RAM wrappers and drops the assertions
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - the flow maps the logic with its own ABC script after the generic pass
   * - ``ADDER_MAP_FILE``
     - empty
     - adders are built from the flow's Kogge-Stone map
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - mapping at the slow corner, timing at both
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram_256x128``, ``fakeram7_64x256``, ``fakeregfile_128x64``
     - the macro shapes used by the RAM wrappers
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - placement halo in microns

The flow refuses any inferred memory over 4096 bits
(``SYNTH_MEMORY_MAX_BITS``), so every larger storage array must sit behind
``yl_ram_sp`` or ``yl_ram_1r1w``.

The timing script checks data pins only. Before placement the synchronized
reset ``rst_n`` is a single unbuffered net with about 27,000 loads, and its
slew would swamp every gate it feeds. The script therefore holds ``rst_n``
released, cuts its driver from the timing graph and turns off recovery and
removal checks. The reset network is timed in the unit layouts, where it is
buffered.

Constraints
-----------

``syn/constraint.sdc`` holds the constraints of the top. ASAP7 times are in
picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - clock ``clk_i``
     - 2353 ps (425 MHz)
     - 390.625 MHz line rate with margin
   * - virtual clock ``clk_io``
     - 2353 ps, source latency 150 ps (``clk_insertion``)
     - the clock of the flops beside the block, which hang on the same
       balanced tree and see its insertion delay
   * - ideal latency of ``clk_i``
     - 150 ps until the clock tree is built
     - cancels the latency of ``clk_io`` before clock tree synthesis.
       Afterwards ``clk_i`` is propagated and the built tree counts instead
   * - input delay, every port except ``clk_i``
     - max 470.6 ps, min 0, from ``clk_io``
     - the logic beside the block on the die keeps 20 % of the cycle
   * - output delay, every output
     - max 470.6 ps, min 0, to ``clk_io``
     - as for the inputs
   * - false path from ``rst_ni``
     -
     - ``rst_ni`` is asynchronous and reaches only the clear pins of
       ``yl_rst_sync``, which releases the design on a clock edge

There is no other exception. Note that the strategy inputs (commit, bind,
cancel) drive logic in their arrival cycle, so the input budget is part of the
timing of those paths.

A minimum delay of zero from ``clk_io`` means a neighbour flop clocked 150 ps
after the clock source, not at the ideal edge. Before the virtual clock was
added, the minimum delays were taken from the ideal edge while the flops of a
unit saw its built tree, so every input-to-flop path had to make up the whole
insertion delay in hold buffers (see `Layout results`_). The 150 ps is one
value for both corners. The measured tree of ``yl_spec_late`` is longer than
that at WC and a little shorter at BC, and the consequence is given with its
layout results.

``syn/unit/unit.sdc`` applies the same file to a unit's own ports. The one
difference is the reset. A unit's ``rst_ni`` is driven by the synchronizer at
the top and is released on a clock edge, so the false path is dropped and
``rst_ni`` gets the same minimum and maximum input delay as any other input.
Recovery and removal of the unit's flops are then checked. The reduced top of
``make pnr_top`` uses ``syn/constraint.sdc`` itself.

Synthesis results
-----------------

The figures below are from one run of ``make synth`` on commit 583be7b, whose
RTL is that of this tree, on a shared machine with a layout job beside it.
The design has no wire load model before placement, so routed slack will be
lower.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - cells (including 45 macros)
     - 453,934
   * - flip-flops
     - 53,770 (34,378 with reset)
   * - memory macros
     - 33 ``fakeram_256x128``, 10 ``fakeregfile_128x64``, 2 ``fakeram7_64x256``
   * - area
     - 110,521 µm²
   * - worst setup slack, WC / BC
     - +459.5 ps / +1195.2 ps
   * - worst hold slack, WC
     - −18.9 ps (81 endpoints, total −1504.6 ps)
   * - worst hold slack, BC
     - −10.0 ps (209 endpoints, total −1044.7 ps)
   * - run time, peak memory
     - 29 min for Yosys, ABC and OpenSTA, 3.2 GB

Setup is met at both corners. The worst path runs from ``strat_value_i`` into
the fixup registers ``fix_q`` of ``u_spec_tx.u_late`` (33 cells, +459.5 ps).
The next run from ``tx_note_o`` of ``u_tx_sched`` into ``avail_q`` of
``u_tcp_state`` (+507.7 ps), and from ``walk_session_o`` of ``u_rtx.u_timers``
into its own ``back_done_o`` register (+551.7 ps), through the acknowledged
check of the walked record. The reclaim hold from ``walk_session_o`` into
``pop_q`` of ``u_rtx.u_records`` has +590.1 ps. The RTL of ``yl_spec_late``
did not change between the runs on commits f05bc56, 9e9f313 and 583be7b,
which gave +576.0 ps, +503.1 ps and +459.5 ps on the first path, so the
synthesis of an unchanged unit varies by about 120 ps from run to run.

Hold fails before the clock tree is built, mostly where an input port drives a
flop directly (``xgmii_rxd_i`` into ``u_mac_rx``, ``strat_op_i`` and
``strat_session_i`` into ``u_spec_tx.u_arm``, ``s_axil_rready_i`` into
``u_host.u_regs``), and by 1.9 ps between registers of ``u_spec_tx.u_tpl`` at
BC. With a minimum input delay of 0 these paths have no delay ahead of the
flop, and the hold repair of the layout flow must add it.

Layout
------

``make pnr`` is the layout sign-off of the block, taken unit by unit. It runs
``scripts/pnr_units.py`` on the 17 units of ``LAYOUT_UNITS`` in the Makefile,
which are the units that ``yl_toe``, ``yl_rtx``, ``yl_spec_tx`` and
``yl_host`` instantiate, the reset synchronizer aside. They are taken one at a
time through the stock flow with ``syn/unit/config.mk`` (``UNIT`` names the
unit) and ``syn/unit/unit.sdc``. Each unit goes through synthesis, floorplan,
placement, clock tree synthesis with hold repair, global and detailed route,
and the final report with OpenRCX extraction, in ``PNR_WORK/<unit>``
(``/tmp/yl_pnr`` by default) on ``PNR_CORES`` cores (3 by default).

``yl_tcp_state`` (102,441 cells at 32 sessions) and ``yl_rtx_banks`` (70,475
cells) are laid out at fewer sessions, because 60,000 cells already take about
18 GB to route. The unit config sets their ``NumSessions`` to
``UNIT_SESSIONS`` (8 by default), which shrinks the per-session state and
banks and keeps the rest of each unit whole. At 8 sessions the flow's
synthesis step gives 31,218 cells for ``yl_tcp_state`` and 41,890 cells with 8
bank macros for ``yl_rtx_banks``, whose bank writers do not shrink with the
session count. Their work folders and table
rows are named with the session count (``yl_tcp_state_s8``). Every other unit
is laid out at 32 sessions. Note that ``make unit_place`` uses the same
config, so pass ``UNIT_SESSIONS=32`` to place one of the two at full size.

``syn/unit/route_report.tcl`` loads the final database of each unit with its
extracted parasitics and writes these figures to ``route_report.log``:

.. list-table::
   :header-rows: 1

   * - Figure
     - Pass condition
   * - signal nets with two or more connections that have a wire
     - at least one
   * - such nets without a wire
     - none
   * - violations left by the detailed router (last count in ``5_2_route.log``)
     - none
   * - worst setup and hold slack at WC and at BC
     - zero or more

A unit passes only if the flow and the report script end without error, every
figure is reported and meets its condition, and the unit has left its final
database, netlist, parasitics, final report and both path reports. The path
reports of an earlier run are removed first. The script prints one table row
per unit and ``N passed, N failed``, and exits non-zero if any unit failed.
``make pnr`` then still runs ``make gate`` before it fails.

You can set ``PNR_UNITS`` to route some of the units, for example ``make pnr
PNR_UNITS=yl_mac_tx``. Such a run is partial. It says so when it starts, lists
every left-out unit as not run, ends with ``partial run, not a layout
sign-off`` and fails whatever the results of the units it routed. Only a run
of every unit can pass.

The unit config reads the whole file list, and the front end elaborates only
the unit below its top. The floorplan is sized for 40 % utilization.
``yl_rx_parse``, ``yl_tx_sched``, ``yl_spec_arm`` and ``yl_host_regs`` get a
fixed die sized for their pins instead, ``yl_tcp_state`` is placed at 25 %,
and the units with many pins place them one track apart. The logic of
``yl_toe`` and ``yl_spec_tx`` between the units, the reset synchronizer and
the wires between units are laid out only in the whole top.
``make pnr_top`` takes the whole ``yl_toe`` through the same flow and the
same checks with ``syn/top/config.mk``, which sets ``NumSessions`` to
``TOP_SESSIONS`` (2 by default) and uses ``syn/constraint.sdc``. It runs in
``PNR_TOP_WORK/yl_toe_s<TOP_SESSIONS>`` (``/tmp/yl_pnr_top`` by default) on
``PNR_CORES`` cores. Every figure of the reduced top in this guide names its
session count. Only the per-session tables and banks shrink with the session
count. The templates, the receive FIFO, the MACs and the frame builder keep
their full size, so the reduced top at 2 sessions is still 162,347 cells after
synthesis.

Layout results
--------------

The figures below are from ``scripts/pnr_units.py`` (the command that
``make pnr`` runs), started once per unit with three cores on a shared
machine. They were measured on older RTL, with the minimum port delays taken
from the ideal clock edge, and have not been run again with ``clk_io``. Slack
is given as worst / total negative, in picoseconds, after OpenRCX extraction.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Routed nets
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Run time
   * - ``yl_mac_tx``
     - 5,203
     - 5,338
     - 0
     - +1033.5 / 0
     - +25.9 / 0
     - +1294.5 / 0
     - +7.5 / 0
     - 56 min, 2.7 GB
   * - ``yl_mac_rx``
     - 5,305
     - 5,363
     - 0
     - +891.9 / 0
     - +38.2 / 0
     - +1666.3 / 0
     - +5.8 / 0
     - 16 min, 2.8 GB

Both units passed in those runs. Most of the run time is detailed routing,
which needed five passes for ``yl_mac_tx`` and four for ``yl_mac_rx``, and ran
slower while the machine was loaded.

Both were routed again with the port budget on ``clk_io``
(``scripts/pnr_units.py --work /tmp/L1/pnr2 --cores 3 <unit>`` on commit
4d698ec):

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after layout
     - Routed nets
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Run time
   * - ``yl_mac_tx``
     - 4,827
     - 4,962
     - 0
     - +874.5 / 0
     - +35.5 / 0
     - +1348.1 / 0
     - −14.7 / −648.2
     - 29 min
   * - ``yl_mac_rx``
     - 4,898
     - 4,955
     - 0
     - +1054.7 / 0
     - +10.8 / 0
     - +1601.2 / 0
     - −15.0 / −467.7
     - 25 min

Neither passes. Hold fails at BC on flop-to-output paths (``xgmii_txd_o``
and ``rx_word_o``), for the reason given for ``yl_spec_late`` below.

``yl_spec_late`` (19,938 cells after synthesis, 2,191 flops) was run again
with the virtual clock ``clk_io`` (``scripts/pnr_units.py --cores 3
yl_spec_late`` on commit ead7298, whose ``yl_spec_late`` RTL is unchanged in
64e0580). Clock tree synthesis built a
tree of 145 buffers with four buffers from root to every sink. Before the hold
repair 915 endpoints failed hold by up to 77.2 ps, among them the removal of
the output flops from ``rst_ni`` and the wide memory read data into
``row_high_q`` and ``ring_q``. The repair met all of them with 584 hold
buffers (+0.025 ps left), and setup kept +181.3 ps. In the earlier run, with
the minimum delays taken from the ideal edge, 2,136 endpoints failed by up to
217.3 ps and the repair stopped 128.2 ps short after 4,259 buffers.

The first run's detailed route was stopped after its second pass with 807
violations. A second run, ``scripts/pnr_units.py --work /tmp/L1/pnr --cores 3
yl_spec_late`` on commit 4d698ec, routed it in 187 minutes on a loaded
machine:

.. list-table::
   :header-rows: 1

   * - Cells after layout
     - Routed nets
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - 22,528
     - 23,394
     - 0
     - +105.5 / 0
     - +29.7 / 0
     - +976.5 / 0
     - −7.4 / −306.4

Every net is routed with no violation left, and setup and hold are met at
WC. Hold fails at BC on flop-to-output paths (``cap_wr_o``), by up to 7.4 ps,
because the BC tree reaches the output flops up to 30 ps earlier than the
150 ps that the SDC gives ``clk_io`` (see below). The unit does not pass.

The insertion delay of that tree, timed after clock tree synthesis with wires
estimated from the placement (``report_clock_latency``), is:

.. list-table::
   :header-rows: 1

   * - Corner
     - Insertion delay, rising edge
     - Difference to ``clk_insertion`` (150 ps)
   * - WC
     - 189.9 ps to 229.1 ps
     - 40 ps to 79 ps longer
   * - BC
     - 120.3 ps to 149.5 ps
     - up to 30 ps shorter

At WC the flops of the unit are clocked later than the neighbour flops that
the SDC assumes, so a path from an input to a flop must add the difference in
delay to meet hold, which is what the 584 hold buffers do. Outputs gain the
same amount of hold margin. At BC the order is reversed but smaller: an input
path gets up to 30 ps of credit, and an output path needs up to 30 ps more
delay. One latency value cannot match both corners, because the tree is
about 1.5 times slower at WC. ``syn/unit/route_report.tcl`` prints the
latency of the routed tree at both corners with each run.

No other unit has a routed figure at 32 sessions with ``clk_io``. The placed
figures of the units are in `Unit placement`_. ``yl_host_events`` reached
clock tree synthesis in an earlier run on older RTL (33,578 cells) and an
earlier SDC, where 3,927 endpoints failed hold by up to 296.9 ps with the
minimum delays from the ideal edge, and the repair met them with 1,353 hold
buffers (+0.5 ps left).

Reduced top
~~~~~~~~~~~

``make pnr_top`` has not reached a routed top, after two attempts. The first
run at 2 sessions, on commit ead7298 with four cores, synthesized 162,347
cells and ended on a termination signal 26 minutes into macro placement.

For the second, the flow's synthesis step was run at 2 sessions on commit
07e3026 (before the state unit's fetch stage), flat and by hierarchy, and then on a scratch copy with every
entry count that does not follow the session count cut down (the ingress and
capture queues of the bank writers from 16 and 8 to 4, the commit queue and
the receive event FIFO from 16 to 4, the templates from 16 to 2 and the
egress record ring from 32 to 8). The design gave 163,736 cells flat, and the
scratch copy 121,883. About 93,000 cells of the 2-session top are in units
without any entry count (the frame builder, the late merge of
``yl_spec_late``, the state unit, the register file, the MACs), so no
parameter brings the top near the 40,000 cells that route here in a few hours
(60,000 cells take about 18 GB). No parameter was added to the RTL, and the
top was not taken further.

.. list-table::
   :header-rows: 1

   * - Part, 2 sessions, by hierarchy
     - Cells
     - Cells in the scratch copy
   * - ``yl_rtx_writer`` ingress and capture
     - 38,686
     - 17,704
   * - ``yl_spec_late``
     - 21,472
     - 20,924
   * - ``yl_rx_parse``
     - 16,322
     - 8,633
   * - ``yl_spec_tpl``
     - 14,855
     - 5,934
   * - ``yl_spec_build``
     - 14,324
     - 14,387
   * - ``yl_tcp_state`` with its check and event stages
     - 17,258
     - 17,063
   * - ``yl_rtx_records``
     - 9,684
     - 3,880
   * - ``yl_host_regs``
     - 9,107
     - 9,112

The sums by hierarchy are about 11 % above the flat count, because logic is
not optimized across module boundaries.

Gate-level simulation
---------------------

``make gate`` runs ``scripts/gate_check.py`` four times. The netlists run in
Icarus with the platform's ``*RVT*`` cell models and ``empty.v``, and with
simple models of the memory macros in ``syn/gate/fakeram_models.v``. Each
testbench clocks the design for two or three cycles with ``rst_ni`` high, so
every flop and output starts unknown, then holds ``rst_ni`` low and releases
it.

.. list-table::
   :header-rows: 1

   * - Design
     - Testbench
     - Checks
   * - routed ``yl_mac_tx`` (``6_final.v`` from ``make pnr``)
     - ``syn/gate/tb_mac_tx.v``
     - every output known in every cycle after reset, eight frames of 8 to
       1514 bytes sent at the first legal start, each found on the lane with
       its preamble, padding to 60 bytes, an FCS equal to Python's
       ``zlib.crc32`` and /T/ directly after it, and a gap of at least 5 bytes
   * - synthesized top (``1_2_yosys.v`` from ``make synth``)
     - ``syn/gate/tb_toe.v``
     - every ready, valid and response output of every port and the transmit
       lane known in every cycle after reset, the ID register read, and two
       writes of ``LOCAL_MAC_LO`` read back with an OKAY response
   * - RTL with ``NumSessions`` = ``TOP_SESSIONS``, in Verilator with
       assertions on
     - ``syn/gate/tb_session.v``
     - one session end to end, as below
   * - reduced top, ``6_final.v`` of ``make pnr_top`` when it exists, else
       its ``1_2_yosys.v``
     - ``syn/gate/tb_session.v``
     - the same session

The session testbench sets up the global and session 0 registers and writes
template 0 (32 bytes, one 4-byte late field at offset 4), then opens the
session. The testbench plays the peer. It reads the SYN off the transmit lane
and answers with a SYN-ACK carrying an MSS option, built with its own IPv4 and
TCP checksums and FCS. Then it sends a 40-byte order on ``s_order_t*`` and
acknowledges the data frame, and arms, binds and commits the template and
acknowledges that frame too. It arms, binds and commits the template a second
time and cancels the frame in the eighth cycle after its /S/. Every frame in
both directions is written out. ``scripts/gate_check.py`` draws the addresses,
sequence numbers, payloads and bind values from a fixed seed and checks:

* every control output, and the payload of every valid beat, known in every
  cycle after reset, and no register access with an error response,
* exactly five frames out (SYN, ACK, order, armed frame, cancelled frame),
  with the expected addresses, ports, flags, sequence and ACK numbers,
* the order's payload as sent, and the armed frame's payload equal to the
  template with the bound value in its field and a fixup word that keeps the
  template's ones' complement sum,
* the cancelled frame cut by /E/ after its bound field and before its fixup
  word, with the complement of its FCS in the last four bytes,
* seven accepted strategy responses, one ESTABLISHED event and no other,
  ``SND_UNA`` after each ACK, and ``SND_NXT`` unchanged by the cancelled frame,
* both captures with ``dv/scripts/check_pcap.py``, the pcap checks of the RTL
  tests (zlib, scapy and tshark).

The first two session runs passed on their first complete attempt, with the
same transmit bytes in the same cycles:

.. list-table::
   :header-rows: 1

   * - Design
     - Result
     - Run time, peak memory
   * - RTL at 2 sessions, commits ead7298 and 64e0580 (Verilator)
     - passed, five frames out, the cancelled frame cut after 64 bytes,
       ``check_pcap.py`` passed, 0 cycles with an unknown output
     - 5 to 10 min, most of it compiling, 0.3 GB
   * - synthesized reduced top at 2 sessions (``1_2_yosys.v`` of the run in
       `Reduced top`_, commit ead7298, 162,347 cells, Icarus)
     - passed, the same checks, 0 cycles with an unknown output after reset
     - 9 min, 1.9 GB
   * - RTL at 2 sessions, commit d4d24bd, the RTL of release 1.0
       (Verilator)
     - passed, the same checks
     - 2 min
   * - synthesized reduced top at 2 sessions, commit d4d24bd (the flow's
       synthesis step alone with ``syn/top/config.mk``, Icarus)
     - failed: the TCP checksum of the order frame has six unknown bits
       (3 cycles with an unknown output), the other four frames are known and
       as expected
     - 3 min

The unknown checksum bits of the release netlist were traced back through the
frame builder, the record RAM and the ingress queue to ``acc_q`` of
``yl_host_ingress``, the payload sum accumulator, which has no reset. Its
first beat adds to zero, so the RTL never uses its old value, but synthesis
built that select with ``acc_q[18]`` itself choosing between two terms that
are both zero on a first beat, and Icarus gives an unknown output for an
unknown select. With all 32 flops of ``acc_q`` forced to 0, and in a second
run to 1, before the first order, both runs sent the same bytes with the
checksum 0x7655 and passed every check. This is X pessimism of the
simulation, not a fault of the design, but the check fails as it stands.

The session takes about 650 cycles. The command was ``python3
scripts/gate_check.py session <netlist or rtl> --work <folder>``, which
``make gate`` runs. The routed ``yl_mac_tx`` and the top netlist of ``make
synth`` were not simulated again in this round.

Icarus has no concurrent assertions. The RTL run checks the design's own
assertions from the end of reset on, and holds them off before, because the
random state before the first reset breaks them. Every other input is held
quiet, and ``tick_i`` stays low, so no timer runs.

Unit placement
--------------

``make unit_place UNIT=<unit>`` runs the unit config up to global placement
(``3_3_place_gp``) in ``/tmp/yl_unit/<unit>`` (set ``UNIT_WORK`` to move it)
and reports the worst setup paths at WC with wires estimated from the
placement (``syn/unit/place_timing.tcl``). The run has no hold repair, clock
tree or routing, and the clock is still ideal, so the 150 ps of ``clk_i`` and
``clk_io`` cancel. The worst slack covers every path group, recovery of the
reset pins included.

The table gives one run of ``make unit_place UNIT=<unit>`` per unit at 32
sessions, with three cores on a shared machine. Cells, flip-flops, macros and
area are those of synthesis (``synth_stat.txt``). The RTL column names the
commit whose RTL was read. The RTL of ``yl_mac_tx`` and ``yl_mac_rx`` is the
same in both.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Area (µm²)
     - WC setup slack after global placement
     - RTL
     - Run time, peak memory
     - Make target
   * - ``yl_mac_tx``
     - 4,520
     - 197
     - 0
     - 635
     - +918.2 ps
     - ead7298
     - 7 min, 0.5 GB
     - ``make unit_place UNIT=yl_mac_tx``
   * - ``yl_mac_rx``
     - 4,506
     - 302
     - 0
     - 677
     - +1121.0 ps
     - ead7298
     - 13 min, 0.5 GB
     - ``make unit_place UNIT=yl_mac_rx``
   * - ``yl_rx_parse``
     - 24,532
     - 3,172
     - 0
     - 3,340
     - +261.4 ps
     - 64e0580
     - 30 min, 0.9 GB
     - ``make unit_place UNIT=yl_rx_parse``
   * - ``yl_rtx_records``
     - 38,528
     - 5,765
     - 8
     - 7,428
     - +605.8 ps
     - 64e0580
     - 29 min, 1.1 GB
     - ``make unit_place UNIT=yl_rtx_records``
   * - ``yl_tx_sched``
     - 18,077
     - 751
     - 0
     - 1,797
     - +239.4 ps
     - 9e9f313
     - 4 min, 0.8 GB
     - ``make unit_place UNIT=yl_tx_sched``
   * - ``yl_spec_late``
     - 19,938
     - 2,191
     - 0
     - 2,536
     - +168.7 ps
     - ead7298
     - see below
     - ``make unit_place UNIT=yl_spec_late``
   * - ``yl_rtx_timers``
     - 33,636
     - 2,385
     - 0
     - 4,039
     - +179.7 ps
     - 583be7b
     - 7 min, 0.9 GB
     - ``make unit_place UNIT=yl_rtx_timers``
   * - ``yl_tcp_state``
     - 105,309
     - 13,167
     - 0
     - 14,131
     - +145.0 ps
     - 583be7b
     - 27 min, 2.1 GB
     - ``make unit_place UNIT=yl_tcp_state UNIT_SESSIONS=32``
   * - ``yl_rtx_banks``
     - 70,475
     - 5,499
     - 32
     - 51,911
     - −1262.1 ps
     - 4d698ec
     - 2 h 9 min, 1.9 GB
     - ``make unit_place UNIT=yl_rtx_banks UNIT_SESSIONS=32``
   * - ``yl_host_events``
     - 33,578
     - 3,838
     - 0
     - 4,540
     - +603.7 ps
     - 4d698ec
     - 15 min, 1.0 GB
     - ``make unit_place UNIT=yl_host_events``
   * - ``yl_host_egress``
     - 5,234
     - 846
     - 2
     - 1,249
     - +1154.5 ps
     - 4d698ec
     - 4 min, 0.6 GB
     - ``make unit_place UNIT=yl_host_egress``
   * - ``yl_host_ingress``
     - 29,204
     - 3,333
     - 0
     - 4,075
     - +362.5 ps
     - 4d698ec
     - 12 min, 0.8 GB
     - ``make unit_place UNIT=yl_host_ingress``
   * - ``yl_spec_build``
     - 17,839
     - 2,825
     - 0
     - 2,394
     - +769.8 ps
     - f05bc56
     - 6 min, 0.7 GB
     - ``make unit_place UNIT=yl_spec_build``
   * - ``yl_spec_tpl``
     - 14,490
     - 2,039
     - 1
     - 3,250
     - +920.5 ps
     - 4d698ec
     - 7 min, 0.6 GB
     - ``make unit_place UNIT=yl_spec_tpl``
   * - ``yl_spec_arm``
     - 17,287
     - 317
     - 0
     - 1,597
     - +210.3 ps
     - 1426509
     - 20 min, 0.9 GB
     - ``make unit_place UNIT=yl_spec_arm``
   * - ``yl_spec_hdr``
     - 9,213
     - 358
     - 2
     - 4,105
     - +913.7 ps
     - 1426509
     - 15 min, 0.8 GB
     - ``make unit_place UNIT=yl_spec_hdr``
   * - ``yl_host_regs``
     - 55,841
     - 8,184
     - 0
     - 7,340
     - +436.3 ps
     - bd3aa8c
     - 36 min, 1.5 GB
     - ``make unit_place UNIT=yl_host_regs``

Every unit placed but ``yl_rtx_banks`` meets setup at WC after global
placement. The worst path of each other unit starts at an input that drives
logic in its arrival cycle: ``rx_word_i`` into ``rx_evt_o`` of
``yl_rx_parse`` (+261.4 ps), ``kill_i`` through to the output
``rtx_req_pop_o`` of ``yl_tx_sched`` (+239.4 ps, with +456.2 ps for the worst
path into a flop, ``kill_i`` to ``sel_q``), ``bind_field_i`` into ``fix_q``
of ``yl_spec_late`` (+168.7 ps), ``ord_commit_i`` into ``bank_free_o`` of
``yl_rtx_records`` (+605.8 ps), ``status_i`` into ``count_q`` of
``yl_rtx_timers`` (+179.7 ps), and ``sess_cfg_i`` into the published state
``status_o`` of ``yl_tcp_state`` (+145.0 ps). The figure of ``yl_spec_late`` is
read from the global placement of its ``make pnr`` run, which uses the same
config.

``yl_rtx_timers`` has 4,694 pins, more than the 4,304 slots of a 40 % die at
the default pin spacing, so its config places them one track apart.

``yl_rtx_banks`` holds the 32 bank macros of 1,404 µm² each on a 365 µm die.
Its worst paths (total negative slack −134,229 ps) run from ``done_o`` of
the capture writer through select buffer trees of fanout 40 to 60 into the
write data pins of the macros. The last gate of the worst path, a small
multiplexer cell, drives 64 fF of wire to its macro pin with a slew of about
1 ns, and the path misses by 1262.1 ps. The flow's resizing step, which
buffers long wires, comes after the point this run measures, and the unit has
not been taken further, so it is not known whether buffering alone closes it
or a register stage beside the macros is needed.

``yl_spec_arm`` (8,347 pins), ``yl_spec_hdr`` (5,808 pins) and
``yl_host_regs`` (12,960 pins) stopped at pin placement with the default pin
spacing. The config now places their pins one track apart, on a 140 µm die
for ``yl_spec_arm`` and a 180 µm die for ``yl_host_regs``, and all three
placed with it.

After the bind's fixup sum was restructured, ``yl_spec_late`` (21,768
cells after synthesis, 2,240 flops, 2,748 µm²) has a worst setup slack of
+140.8 ps at WC after global placement, on a path from ``init_i`` into
``fix_q``. From the bind request into ``fix_q`` the worst
slack is +397.9 ps from ``bind_field_i`` and +360.5 ps from ``bind_value_i``
(``report_checks -from`` on the same placed database). Note that this run
gives every input the top's input delay of 470.6 ps, also ``init_i`` and
``desc_i``, which on the die come from registers of ``yl_spec_arm``.

``yl_tcp_state`` is built so that no input selects a session through a wide
multiplexer ahead of an add (see :doc:`tcp_state`). ``make unit_place
UNIT=yl_tcp_state UNIT_SESSIONS=32`` on commit 583be7b synthesizes it to
105,309 cells, of which 13,167 are flip-flops, in 14,131 µm², and places it
on a 240 µm die (25 % utilization, pins one track apart). The worst WC setup
slack after global placement is +145.0 ps with no failing endpoint, from
``sess_cfg_i`` into ``status_o``, followed by ``tx_note_i`` into
``avail_q`` (+158.2 ps). Global placement took 15 min of the 27 min run, and
its routability loop ended at a weighted routing congestion of 1.063 with a
peak of 2.1 GB.

Reclaim hold path
~~~~~~~~~~~~~~~~~

The reclaim hold crosses two units. ``yl_rtx_timers`` selects the head index
of the walked session with a 32:1 multiplexer, compares its distance from the
walk index and drives ``reclaim_hold_o``. ``yl_rtx_records`` applies it as
``hold_i`` ahead of the round-robin reclaim pick into ``pop_q`` in the same
cycle. No unit placement times the path whole, so each half was read from
its placed database with ``report_checks -from`` and ``-to``, and the halves
were added with the two 470.6 ps port budgets taken out. The table gives WC
setup slack.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack
     - Measured by
   * - ``walk_session_q`` to ``pop_q``, whole design, before placement
     - +590.1 ps
     - ``make synth`` on commit 583be7b
   * - ``head_i`` to ``reclaim_hold_o``
     - +469.2 ps
     - ``make unit_place UNIT=yl_rtx_timers`` on commit 583be7b
   * - ``walk_session_q`` to ``reclaim_hold_o``
     - +583.7 ps
     - the same placement
   * - ``head_q`` to ``head_o``
     - +1569.8 ps
     - ``make unit_place UNIT=yl_rtx_records`` on commit 64e0580
   * - ``hold_i`` to ``pop_q``
     - +831.5 ps
     - the same placement
   * - ``walk_session_q`` to ``pop_q``, sum of the placed halves
     - +3.4 ps
     - the two placements
   * - ``head_q`` to ``pop_q``, sum of the placed halves
     - +46.9 ps
     - the two placements

The sums leave out the wire between the two units and add the worst bit of
each half, which need not be one path. The path is not the worst of either
placement. Only a layout of ``yl_rtx`` as a whole, which has not been run,
times it with that wire.
