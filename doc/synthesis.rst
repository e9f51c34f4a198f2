Synthesis
=========

``yl_toe`` is synthesized for ASAP7 with the stock OpenROAD flow scripts and
Yosys, and the netlist is then timed with OpenSTA at the slow (WC) and fast
(BC) corners. The RAM wrappers instantiate the platform macros by shape when
``YL_ASAP7`` is defined, so the full-size design is synthesized with its 43
memory macros in place.

Running
-------

You need Yosys with ``read_slang``, OpenSTA (``sta``) and the OpenROAD flow
scripts, with ``FLOW_HOME`` pointing to their ``flow`` folder. Run::

   make synth

The target runs the flow's ``synth`` step with ``syn/config.mk`` and then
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

Synthesis of the full design takes about 30 minutes on 8 cores, most of it in
ABC. Timing takes about a minute.

Settings
--------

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
     - placement halo in microns for the layout steps

The flow refuses any inferred memory over 4096 bits
(``SYNTH_MEMORY_MAX_BITS``). Every larger storage array must therefore sit
behind ``yl_ram_sp`` or ``yl_ram_1r1w``.

Constraints
-----------

``syn/constraint.sdc`` holds the constraints. ASAP7 times are in picoseconds.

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
cancel) drive logic in their arrival cycle, so the 20 % input budget is part of
the timing of those paths.

The timing script checks data pins only. Before placement the synchronized
reset ``rst_n`` is a single unbuffered net with about 27,000 loads, and its
slew would swamp every gate it feeds. The script therefore holds ``rst_n``
released, cuts its driver from the timing graph and turns off recovery and
removal checks. The reset network is timed after the reset tree is built in
layout.

Results
-------

The figures below are from one run of ``make synth`` on the RTL with the
speculative path, before the line copies of the ingress writer and the RST
answer of SYN_SENT were added. The design has no wire load model before
placement, so routed slack will be lower.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - cells (including 45 macros)
     - 428,646
   * - flip-flops
     - 49,057
   * - area
     - 106,292 µm²
   * - worst setup slack, WC / BC
     - +79.7 ps / +1009.0 ps
   * - worst hold slack, WC / BC
     - −18.9 ps (81 endpoints) / −10.0 ps (209 endpoints)

Setup is met at both corners. The worst path runs from ``strat_field_i``
through the bind's fixup sum into ``u_spec_tx.u_late.fix_q`` (37 cells), as
the strategy input drives that logic in its arrival cycle. The deepest paths,
38 to 44 cells with +340 ps or more, run from ``u_tx_sched`` (``tx_note_o``)
and ``u_tcp_state``'s own compare stage into the per-session registers of
``u_tcp_state``, and from the arm check of ``u_spec_tx.u_arm``.

Hold fails only where an input port drives a flop directly (for example
``xgmii_rxd_i`` into ``u_mac_rx``, ``strat_op_i`` into ``u_spec_tx`` and
``s_axil_rready_i`` into ``u_host.u_regs``). With a minimum input delay of 0
these paths have no delay ahead of the flop, and the hold repair of the layout
flow adds it.

Unit placement
--------------

You can place one unit alone with the stock flow and time it after global
placement::

   make unit_place UNIT=yl_rx_parse

The target runs the flow with ``syn/unit/<unit>.mk`` up to global placement
(``3_3_place_gp``) in ``/tmp/yl_unit/<unit>`` (set ``UNIT_WORK`` to move it),
on three cores. It then loads the placed design, estimates the wires from the
placement and reports the worst setup paths at the slow corner
(``syn/unit/place_timing.tcl``), also written to ``place_timing.log`` in the
work folder. A unit config names the unit's sources and floorplan and
includes ``syn/unit/common.mk``, which holds the front end, mapping and corner
settings of ``syn/config.mk``. ``syn/unit/unit.sdc`` applies
``syn/constraint.sdc`` to the unit's own ports, so the unit gets the same
clock, the same port budget of 470.6 ps on every input and output, and the
same reset exception. To add a unit, you write its config next to the
existing one.

The unit alone has every session's 4-tuple as a port, about 7,300 pins in
all, and the pins set the die size. ``yl_rx_parse`` is therefore placed on a
120 µm square die with its pins one track apart, at about 32 % utilization.
At the top level those tuples come from registers of ``yl_host``, so the unit
figure includes a full port budget that the top does not spend.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cell area
     - Worst setup slack (WC)
     - Worst path
   * - ``yl_rx_parse``
     - 3,934 µm²
     - +265.3 ps
     - ``match_en_i`` through the lookup (any session matched) and the early
       header decision into the header flags of the event queue
   * - ``yl_tcp_state``
     - not placed
     - +248 ps at floorplan
     - ``rx_evt_i`` through the selection for a late event and the
       session-indexed read, one subtract, into ``check_q``

The run has no hold repair, clock tree or routing, and it takes about half
an hour, most of it in timing-driven global placement. ``yl_tcp_state`` has
about 15,000 pins and 109,000 cells. Its die is sized for the pins at 10 %
utilization, and its global placement did not finish in the time available,
so its figure is the floorplan estimate, before placement. In the same run the
lookup cycle, which combines the six registered tuple vectors and picks the
session, has +620 ps of slack to ``rx_hint_o`` and +998 ps to the registered
session, and the event register has +345 ps.
