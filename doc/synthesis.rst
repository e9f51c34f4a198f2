Synthesis and layout
====================

``yl_toe`` is synthesized at full size for ASAP7 with the stock OpenROAD flow
scripts and Yosys, and the netlist is timed with OpenSTA at the slow (WC) and
fast (BC) corners. The RAM wrappers instantiate the platform macros by shape
when ``YL_ASAP7`` is defined, so the netlist contains its memory macros in
place. The full design is too large to lay out on one machine, so the layout
is run unit by unit, with one config and one SDC for every unit.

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
     - takes each unit of ``PNR_UNITS`` through the stock flow to detailed
       route and extraction, checks the routed figures, then runs ``make gate``
   * - ``make gate``
     - simulates the routed ``yl_mac_tx`` and the synthesized top in Icarus
       from an unknown state
   * - ``make unit_place UNIT=<unit>``
     - places one unit and reports its setup timing after global placement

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
   * - input delay, every port except ``clk_i``
     - max 470.6 ps, min 0
     - the logic beside the block on the die keeps 20 % of the cycle
   * - output delay, every output
     - max 470.6 ps, min 0
     - as for the inputs
   * - false path from ``rst_ni``
     -
     - ``rst_ni`` is asynchronous and reaches only the clear pins of
       ``yl_rst_sync``, which releases the design on a clock edge

There is no other exception. Note that the strategy inputs (commit, bind,
cancel) drive logic in their arrival cycle, so the input budget is part of the
timing of those paths.

``syn/unit/unit.sdc`` applies the same file to a unit's own ports. The one
difference is the reset. A unit's ``rst_ni`` is driven by the synchronizer at
the top and is released on a clock edge, so the false path is dropped and
``rst_ni`` gets the same minimum and maximum input delay as any other input.
Recovery and removal of the unit's flops are then checked.

Synthesis results
-----------------

The figures below are from one run of ``make synth`` on the committed RTL,
with one core. The design has no wire load model before placement, so routed
slack will be lower.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - cells (including 45 macros)
     - 447,465
   * - flip-flops
     - 52,038 (32,726 with reset)
   * - memory macros
     - 33 ``fakeram_256x128``, 10 ``fakeregfile_128x64``, 2 ``fakeram7_64x256``
   * - area
     - 108,830 µm²
   * - worst setup slack, WC / BC
     - +82.0 ps / +1022.4 ps
   * - worst hold slack, WC
     - −18.9 ps (80 endpoints, total −1497.2 ps)
   * - worst hold slack, BC
     - −10.0 ps (208 endpoints, total −1040.3 ps)
   * - run time, peak memory
     - 1 h 27 min for Yosys and ABC on a shared machine, 3.4 GB

Setup is met at both corners. The worst path runs from ``strat_field_i``
through the bind's fixup sum into ``u_spec_tx.u_late.fix_q`` (38 cells),
because the strategy input drives that logic in its arrival cycle. The next
paths, 40 to 45 cells with +245 ps or more, end in ``check_q``, ``avail_q``
and ``ack_sent_q`` of ``u_tcp_state`` and start in its own registers, in
``u_rx_parse`` and in ``tx_note_o`` of ``u_tx_sched``.

Hold fails before the clock tree is built, mostly where an input port drives a
flop directly (``xgmii_rxd_i`` into ``u_mac_rx``, ``strat_op_i`` and
``strat_session_i`` into ``u_spec_tx.u_arm``, ``s_axil_rready_i`` into
``u_host.u_regs``), and by 1.9 ps between registers of ``u_spec_tx.u_tpl`` at
BC. With a minimum input delay of 0 these paths have no delay ahead of the
flop, and the hold repair of the layout flow must add it.

Layout
------

``make pnr`` runs ``scripts/pnr_units.py``, which takes the units of
``PNR_UNITS`` (by default ``yl_mac_tx``, ``yl_mac_rx``, ``yl_tx_sched``,
``yl_host_events`` and ``yl_spec_late``) one at a time through the stock flow
with
``syn/unit/config.mk`` (``UNIT`` names the unit) and ``syn/unit/unit.sdc``.
Each unit goes through synthesis, floorplan, placement, clock tree synthesis
with hold repair, global and detailed route, and the final report with
OpenRCX extraction, in ``PNR_WORK/<unit>`` (``/tmp/yl_pnr`` by default) on
``PNR_CORES`` cores (3 by default). ``syn/unit/route_report.tcl`` then loads
the final database with its extracted parasitics and writes these figures to
``route_report.log``:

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

A unit passes only if every figure is reported and meets its condition. A
missing figure, a flow error or an unreadable log fails the unit. The script
prints one table row per unit and ends with ``N passed, N failed``. It exits
non-zero if any unit failed, and ``make pnr`` then still runs ``make gate``
before it fails.

The unit config reads the whole file list, and the front end elaborates only
the unit below its top. The floorplan is sized for 40 % utilization. A unit
whose pins outnumber its cells (``yl_rx_parse``, ``yl_tcp_state``,
``yl_tx_sched``) gets a die sized for its perimeter instead.
``UNIT=yl_toe`` builds the top with ``NumSessions`` set to ``TOP_SESSIONS``
(2 by default) and keeps the reset false path of the top.

Layout results
--------------

The figures below are from ``scripts/pnr_units.py`` (the command that
``make pnr`` runs), started once per unit on the committed RTL with three
cores on a shared machine. Slack is given as worst / total negative, in
picoseconds, after OpenRCX extraction.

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

Both units pass. Most of the run time is detailed routing, which needed five
passes for ``yl_mac_tx`` and four for ``yl_mac_rx``, and ran slower while the
machine was loaded.

``yl_spec_late`` (19,798 cells after synthesis, 2,191 flops) does not pass.
The flow stops at clock tree synthesis. With the ideal clock after placement
its hold slack is +9.7 ps (WC) and +2.3 ps (BC). Once the clock tree is built,
2,136 endpoints fail hold by up to 217.3 ps, and the repair stops at the
flow's buffer limit after 4,259 hold buffers with 128.2 ps still missing. The
failing paths start at the unit's inputs, mostly the wide read data of the
header and template memories. The minimum input delay of 0 is taken from the
ideal clock edge at the port, while the unit's flops see the delay of a clock
tree for 2,191 sinks, so each of these paths needs that delay in buffers.

``yl_tx_sched`` (12,299 cells after synthesis, 680 flops) stopped at pin
placement on its first run, because its 8,739 pins did not fit the die of a
40 % floorplan. It now gets a 150 µm die with its pins one track apart, on
which pin placement finds 12,380 slots, but it has not been routed.
``yl_host_events`` (33,578 cells after synthesis, 3,838 flops) passed clock
tree synthesis, where 3,927 endpoints failed hold by up to 296.9 ps and the
repair met them with 1,353 hold buffers (+0.5 ps left), and it was stopped
before routing.

The full design (447,465 cells) and the reduced top (``UNIT=yl_toe``) have
not been laid out. ``yl_rx_parse``, ``yl_tcp_state``, ``yl_rtx``,
``yl_spec_tx`` as a whole and the units of ``yl_host`` other than
``yl_host_events`` have not been run through ``make pnr``.

Gate-level simulation
---------------------

``make gate`` runs ``scripts/gate_check.py`` twice in Icarus, with the
platform's ``*RVT*`` cell models and ``empty.v``, and with simple models of
the memory macros in ``syn/gate/fakeram_models.v``. Each testbench clocks the
netlist for two cycles with ``rst_ni`` high, so every flop and output starts
unknown, then holds ``rst_ni`` low and releases it.

.. list-table::
   :header-rows: 1

   * - Netlist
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

Both checks passed in one run of ``make gate``. In the two cycles before
reset nearly every output of both netlists was unknown. The routed ``yl_mac_tx`` sent
all eight frames correctly in 320 cycles. The top netlist of ``make synth``,
with 447,465 cells, compiled and ran its 49 cycles in about four minutes, and
its ``ID`` read returned 0x594C0100.

Icarus has no concurrent assertions and the testbenches hold every other input
quiet. The top test exercises the reset and the register port only, not a
frame through the engine.

Unit placement
--------------

``make unit_place UNIT=<unit>`` runs the same config up to global placement
(``3_3_place_gp``) in ``/tmp/yl_unit/<unit>`` (set ``UNIT_WORK`` to move it)
and reports the worst setup paths at WC with wires estimated from the
placement (``syn/unit/place_timing.tcl``). The run has no hold repair, clock
tree or routing.

The earlier figures of this target (``yl_rx_parse`` +265 ps, ``yl_tcp_state``
+248 ps at floorplan) were measured with per-unit configs, the reset false
path of the top and older RTL. The target has not been run with the present
config on ``yl_rx_parse``.

``yl_spec_late`` (21,768 cells after synthesis, 2,240 flops, 2,748 µm²) has
a worst setup slack of +140.8 ps at WC after global placement, on a path from
``init_i`` into ``fix_q``. From the bind request into ``fix_q`` the worst
slack is +397.9 ps from ``bind_field_i`` and +360.5 ps from ``bind_value_i``
(``report_checks -from`` on the same placed database). Note that this run
gives every input the top's input delay of 470.6 ps, also ``init_i`` and
``desc_i``, which on the die come from registers of ``yl_spec_arm``.

``make unit_place UNIT=yl_tcp_state`` was run after the unit's inputs were
narrowed to the views of ``yl_pkg``. Synthesis gives 119,037 cells, of which
13,175 are flip-flops, in 14,897 µm². A first run at 10 % utilization placed
the 10,186 pins on a 388 µm die and gave the figures below. The config now
asks for 25 % utilization with pins one track apart, which gives a 246 µm die
with 20,388 pin slots and halves the wire length of the port nets. On that die
the worst WC setup slack after global placement is −216.9 ps (total
−175,186.1 ps), on a path from ``rx_evt_valid_i`` into ``inj_ctx_q``. The unit
does not meet timing on either die.

.. list-table::
   :header-rows: 1

   * - Endpoints (388 µm die)
     - Failing
     - Worst WC setup slack
   * - ``check_q``
     - 108
     - −739.3 ps
   * - ``inj_ctx_q``
     - 222
     - −617.0 ps
   * - session fields published on ``status_o``
     - 667
     - −421.4 ps
   * - ``ack_sent_q``
     - 1,024
     - −385.6 ps
   * - ``ack_sent_valid_q``
     - 32
     - −328.0 ps
   * - ``avail_q``
     - 706
     - −314.5 ps

The total negative slack is −707,398.9 ps. At floorplan, before wires, the
worst slack was +252.6 ps. The worst path starts at ``rx_evt_valid_i``, which
selects the session whose context the compare stage reads, and about 500 ps
of it are the buffer tree that carries that selection to the 32-way context
multiplexer. The paths into ``ack_sent_q`` and ``avail_q`` start at
``tx_note_i`` and read the noted session's registers through the same kind of
multiplexer before a 32-bit compare or a four-operand sum.
