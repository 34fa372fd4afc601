Layout
======

The block is laid out unit by unit on IHP SG13G2. Each of the seven unit
modules of the synthesized netlist (``make synth``) is taken as a design of its
own and placed, clock-tree synthesized and routed by the stock
OpenROAD-flow-scripts flow, from one configuration and the constraints that
synthesis reads. Timing is signed off at the slow corner (1.08 V, 125 °C) and
the fast corner (1.32 V, -40 °C, macros at -55 °C) with parasitics extracted
from the routed wires. The router that runs the flow is named in the Tools
document of the tool folder.

``make pnr`` synthesizes the block, lays out every unit, times the whole block
from the routed units, prints the results tables with
``scripts/layout_report.py``, and then runs the equivalence proofs of the
routed netlists and the gate-level tests (``make pnr-equiv`` and ``make gls``,
described in the Netlist document). It fails if any of these fails. The
timing check of synthesis is only reported there, because the routed layouts
are timed with extracted wires. ``make layout-UNIT`` (for example
``make layout-enm_sbm``) lays out one unit, ``make layout`` all of them,
``make layout-block`` times the block, and ``make layout-report`` prints the
tables. The report fails on a missing report or a line it cannot read (exit
code 2) and on a miss of any requirement (exit code 1): negative setup or hold
slack at either corner, a router violation, or an unrouted net. The layouts are
written under ``build/layout``: the routed netlist, DEF, SPEF, SDC and GDS of
unit ``UNIT`` are in ``results/ihp-sg13g2/UNIT/base`` (``6_final.v`` and so on),
and the flow's own reports in ``reports/ihp-sg13g2/UNIT/base``. Every unit
starts from an empty folder, so that no report of an earlier run is read.

Flow
----

The flow copies the synthesized netlist, links the unit module as the top, and
then runs these steps:

.. list-table:: Layout steps
   :header-rows: 1

   * - Step
     - What is done
   * - floorplan
     - die and core from the unit's size, routing tracks, setup repair with
       ideal clocks
   * - macro placement
     - the SRAM macros are placed by the flow's macro placer with a 30 µm halo
   * - power grid
     - core rings and straps, rails, and the macro grid described below
   * - placement
     - global placement (timing and routability driven), pin placement, buffer
       insertion and sizing, detailed placement
   * - clock tree
     - clock tree synthesis, then setup and hold repair with propagated clocks
   * - global route
     - global routing, then setup and hold repair with routed parasitics and
       antenna repair
   * - detailed route
     - detailed routing until no violation is left, fill cells
   * - final report
     - parasitic extraction from the routed wires, timing at both corners, the
       layout summary, and the GDS merged with the macros' GDS by KLayout

Configuration
-------------

The flow is configured by ``syn/layout/config.mk``, which holds the flow's own
variables only, and by three hook scripts and a power grid script beside it,
which hold OpenROAD commands only.

.. list-table:: Flow settings
   :header-rows: 1

   * - Variable
     - Value
     - Reason
   * - ``CORNERS``
     - ``slow fast``
     - sign-off at both corners of the PDK
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_GDS``, ``ADDITIONAL_SLOW_LIBS``,
       ``ADDITIONAL_TYP_LIBS``, ``ADDITIONAL_FAST_LIBS``
     - every macro that the RAM tile can place
     - the list is read from ``enm_sram_tile`` itself, as in synthesis
   * - ``SDC_FILE``
     - ``syn/enm_harq.sdc``
     - the constraints of synthesis
   * - ``HOLD_SLACK_MARGIN``
     - 0.2 ns
     - hold is repaired beyond zero, to leave room for the difference between
       the repair's estimate and the extracted wires
   * - ``SETUP_SLACK_MARGIN``
     - 0.05 ns
     - the same for setup
   * - ``TNS_END_PERCENT``
     - 100
     - every failing endpoint is repaired, not only the worst
   * - ``PLACE_DENSITY``
     - 0.60
     - a little below the 0.65 that the flow sets for this PDK, for routing
       room at the pin edges of the macros
   * - ``MACRO_PLACE_HALO``
     - 30 µm by 30 µm
     - room for the pin escape of the macros, whose signal pins all lie on
       one edge
   * - ``PDN_TCL``
     - ``syn/layout/pdn.tcl``
     - adds the macro grid to the PDK's grid
   * - ``PRE_FLOORPLAN_TCL``, ``POST_FLOORPLAN_TCL``
     - ``floorplan_pre.tcl``, ``floorplan_post.tcl``
     - reset pins untimed during the floorplan only, see below
   * - ``POST_FINAL_REPORT_TCL``
     - ``final_post.tcl``
     - writes ``6_layout_summary.rpt``: cells, area, utilization, worst setup
       and hold slack per corner, and every signal net without a wire

Constraints
-----------

Layout reads ``syn/enm_harq.sdc``, the constraints of synthesis, which are
described in the Synthesis document. For a unit, ``clk`` and ``rst_n`` are the
unit's own ports, and every other input and output has the same budgets as a
port of the block: 3.125 ns maximum and 0.521 ns minimum delay. A path between
two units is therefore split into two budgets, each unit given 70% of the
period for its share.

The design resets synchronously, and synthesis builds its registers from flops
whose asynchronous reset pin it ties high through a port of the unit. Until
placement buffers it, that tie net runs from one driver to every register, so
its delay says nothing of the design. The floorplan hooks therefore take the
recovery and removal checks of the register reset pins out of timing
(``set_false_path -to [all_registers -async_pins]``) for the floorplan's setup
repair, and put them back (``unset_path_exceptions``) before the floorplan is
written. From placement on, every pin is timed. The SDC carries the reason
with the other constraints, and there is no other timing exception.

Hold is repaired by the flow after the clock tree and again after global
routing, with a margin of 0.2 ns at both corners. The extracted wires of the
routed layout take some of that margin back, so the final hold slacks are
smaller than 0.2 ns but stay positive. In the logs of ``make layout``,
the worst hold slack with ideal clocks lies at the data inputs of the SRAM
macros, whose hold requirement is long (-0.56 ns at a soft-buffer macro of
``enm_sbm``). After the clock tree, registers that take a unit input, or sit
late on the unit's clock tree, come out as bad (down to -0.56 ns in
``enm_sbm`` and -0.44 ns in ``enm_vit_core``), because the minimum input delay
of 0.521 ns is counted from the clock at the port. The repair after the clock
tree adds between 56 (``enm_control``) and about 5,800 (``enm_vit_core``) hold
buffers per unit.

Power grid
----------

The core grid follows the flow's grid for this PDK: a ring of TopMetal1 and
TopMetal2, rails on Metal1 along the rows, and straps of TopMetal1 and
TopMetal2 at a 75.6 µm pitch. The SRAM macros have their supply pins
(``VDD!``, ``VDDARRAY!`` and ``VSS!``) as vertical Metal4 bars. A grid over
every macro lays horizontal Metal5 stripes (2 µm wide, a VDD and a VSS stripe
every 40 µm) across those bars, with vias from Metal4 to Metal5 where they
cross a bar of the same net, and from Metal5 up to the TopMetal1 straps of the
core grid. ``VDD!`` and ``VDDARRAY!`` are both joined to VDD. The ``VDD!``
bars end 38.8 µm from the pin edge of the macro, and the 40 µm pitch places a
VDD stripe over them in every orientation the placer can choose.

Units and sizes
---------------

The units with macros get a fixed die that holds their macros with the halo and
room for the cells. The others are sized from a core utilization.

.. list-table:: Unit floorplans
   :header-rows: 1

   * - Unit
     - Macros
     - Die or utilization
     - Reason
   * - ``enm_sbm``
     - ten 1024x64 (soft buffers), one 256x32 (process table)
     - 2,300 µm by 2,200 µm
     - the soft-buffer macros take 2.64 mm² of the die, the cells 0.23 mm²
   * - ``enm_vit_core``
     - seven 256x64 (checkpoints and traceback)
     - 1,700 µm by 1,600 µm
     - the most cells of any unit (33,000 from synthesis) beside 0.65 mm² of
       macros
   * - ``enm_transmit``
     - one 1024x32 (payload slots)
     - 1,150 µm by 1,100 µm
     - 0.45 mm² of cells beside one macro
   * - ``enm_ingest``
     - four 1024x8 (staging banks)
     - 800 µm by 700 µm
     - the macros are 147 µm wide and 336 µm tall, the cells few
   * - ``enm_list``
     - none
     - 45% utilization
     - leaves room for the hold buffers, which bring the final utilization to
       about 51%
   * - ``enm_feedback``
     - none
     - 45% utilization
     - as ``enm_list``
   * - ``enm_control``
     - none
     - 35% utilization
     - the smallest unit, whose core must still hold the power ring

Block timing
------------

``make layout-block`` reads the top module of the synthesized netlist with the
routed netlists of the seven units in its place, annotates each unit with its
extracted parasitics, applies the SDC to the block's ports and times the block
at both corners with propagated clocks. This checks the paths between units as
a whole, which the unit layouts check only as two port budgets whose sum
exceeds the period, and it includes the difference in clock insertion delay
between the units. The wires between the units are taken as ideal, because the
units are not assembled into one die.

Results
-------

The tables below were printed by ``make layout-report`` on a copy of the
revision whose RTL this document describes, after the steps of ``make pnr``
(synthesis, the seven layouts and the block timing) were run one at a time
with two threads per layout. Every unit is routed
with no router violation and no unrouted net, and meets setup and hold at both
corners at 10.417 ns. The cell count includes the buffers, hold buffers and
clock-tree cells of layout, and leaves out fill cells. The area is that of the
cells and macros, and the utilization is that area over the core area. The
worst setup slack of a unit is often on a path from a port, which is timed
with the port budget, so the second table gives the worst path between
registers or macros. The smallest margin between registers is the read of a
soft-buffer macro of ``enm_sbm`` into the register behind it, where the
macro's own clock-to-output time of 7.3 ns at the slow corner leaves little
for the wire.

.. list-table:: Layout results (slacks in ns)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Die (µm)
     - Area (µm²)
     - Utilization
     - Setup slow
     - Setup fast
     - Hold slow
     - Hold fast
     - DRC
     - Unrouted
   * - ``enm_sbm``
     - 19,449
     - 11
     - 2300 x 2200
     - 2,967,139
     - 60.9%
     - +2.002
     - +3.211
     - +0.331
     - +0.191
     - 0
     - 0
   * - ``enm_vit_core``
     - 44,051
     - 7
     - 1700 x 1600
     - 1,309,098
     - 50.8%
     - +3.903
     - +5.797
     - +0.315
     - +0.157
     - 0
     - 0
   * - ``enm_transmit``
     - 36,255
     - 1
     - 1150 x 1100
     - 655,064
     - 56.0%
     - +3.135
     - +3.612
     - +0.287
     - +0.183
     - 0
     - 0
   * - ``enm_list``
     - 30,733
     - 0
     - 996 x 996
     - 472,735
     - 51.5%
     - +3.457
     - +3.751
     - +0.324
     - +0.180
     - 0
     - 0
   * - ``enm_feedback``
     - 24,506
     - 0
     - 883 x 883
     - 359,894
     - 50.4%
     - +3.495
     - +3.763
     - +0.285
     - +0.191
     - 0
     - 0
   * - ``enm_ingest``
     - 1,917
     - 4
     - 800 x 700
     - 225,176
     - 45.3%
     - +3.130
     - +3.616
     - +0.200
     - +0.191
     - 0
     - 0
   * - ``enm_control``
     - 1,274
     - 0
     - 244 x 244
     - 17,084
     - 40.2%
     - +2.005
     - +3.155
     - +0.489
     - +0.189
     - 0
     - 0

.. list-table:: Worst register-to-register paths
   :header-rows: 1

   * - Unit
     - Check
     - Slack (ns)
     - Start
     - End
   * - ``enm_sbm``
     - setup, slow
     - +2.292
     - ``u_soft.u_ram.g_macro.g_rows[1].g_cols[0].u_tile.g_1024x64.u_macro/A_DOUT[21]``
     - ``u_soft.u_ram.g_macro.tile_q[85]$_DFF_P_/D``
   * - ``enm_sbm``
     - hold, fast
     - +0.191
     - ``u_soft.u_ram.g_macro.row_d1[2]$_DFF_P_/Q``
     - ``u_soft.u_ram.g_macro.row_d2[2]$_DFF_P_/D``
   * - ``enm_vit_core``
     - setup, slow
     - +3.937
     - ``u_acs.group_q[0]$_SDFFE_PP0P_/Q``
     - ``u_acs.pm_part_q[386]$_DFFE_PP_/D``
   * - ``enm_vit_core``
     - hold, fast
     - +0.157
     - ``u_acs.pm_part_q[208]$_DFFE_PP_/Q``
     - ``u_acs.pm_q[112]$_DFFE_PP_/D``
   * - ``enm_transmit``
     - setup, slow
     - +3.392
     - ``u_payload.g_macro.g_rows[0].g_cols[0].u_tile.g_1024x32.u_macro/A_DOUT[11]``
     - ``u_payload.g_macro.tile_q[11]$_DFF_P_/D``
   * - ``enm_transmit``
     - hold, fast
     - +0.183
     - ``in_data_q[20]$_DFFE_PP_/Q``
     - ``u_payload.g_macro.g_rows[0].g_cols[0].u_tile.g_1024x32.u_macro/A_DIN[20]``
   * - ``enm_list``
     - setup, slow
     - +3.987
     - ``node_step_q[1]$_DFFE_PP_/Q``
     - ``u_pathbuf.g_lane[2].u_lane.g_flops.array_q[5]$_DFFE_PP_/D``
   * - ``enm_list``
     - hold, fast
     - +0.180
     - ``u_pathbuf.g_lane[2].u_lane.g_flops.array_q[5]$_DFFE_PP_/Q``
     - ``u_pathbuf.g_lane[2].u_lane.g_flops.out_q[5]$_DFF_P_/D``
   * - ``enm_feedback``
     - setup, slow
     - +4.345
     - ``u_counters.update_link_q[2]$_DFFE_PP_/Q``
     - ``u_counters.count_q[3][176]$_SDFF_PP0_/D``
   * - ``enm_feedback``
     - hold, fast
     - +0.191
     - ``u_out.out_data_q[0]$_DFFE_PP_/Q``
     - ``u_out.out_data_q[0]$_DFFE_PP_/D``
   * - ``enm_ingest``
     - setup, slow
     - +3.327
     - ``g_bank[0].u_ram.g_macro.g_rows[1].g_cols[0].u_tile.g_1024x8.u_macro/A_DOUT[1]``
     - ``g_bank[0].u_ram.g_macro.tile_q[9]$_DFF_P_/D``
   * - ``enm_ingest``
     - hold, fast
     - +0.191
     - ``write_data[0]$_DFFE_PP_/Q``
     - ``g_bank[0].u_ram.g_macro.g_rows[1].g_cols[0].u_tile.g_1024x8.u_macro/A_DIN[0]``
   * - ``enm_control``
     - setup, slow
     - +5.399
     - ``tick_div_q[1]$_SDFFE_PP0P_/Q``
     - ``tick_count_q[13]$_SDFF_PP0_/D``
   * - ``enm_control``
     - hold, fast
     - +0.189
     - ``tick_div_q[20]$_SDFFE_PP0P_/Q``
     - ``tick_div_q[20]$_SDFFE_PP0P_/D``

.. list-table:: Whole block from the routed units
   :header-rows: 1

   * - Check
     - Worst slack (ns)
     - Worst register path (ns)
     - Start
     - End
   * - setup, slow
     - +2.005
     - +2.292
     - ``u_sbm/u_soft.u_ram.g_macro.g_rows[1].g_cols[0].u_tile.g_1024x64.u_macro/A_DOUT[21]``
     - ``u_sbm/u_soft.u_ram.g_macro.tile_q[85]$_DFF_P_/D``
   * - setup, fast
     - +3.155
     - +7.085
     - ``u_sbm/cur_pid_q[7]$_SDFFE_PP0P_/Q``
     - ``u_sbm/u_pool.reached_q[5]$_SDFF_PP0_/D``
   * - hold, slow
     - +0.249
     - +0.389
     - ``u_vit_core/u_acs.pm_part_q[208]$_DFFE_PP_/Q``
     - ``u_vit_core/u_acs.pm_q[112]$_DFFE_PP_/D``
   * - hold, fast
     - +0.157
     - +0.157
     - ``u_vit_core/u_acs.pm_part_q[208]$_DFFE_PP_/Q``
     - ``u_vit_core/u_acs.pm_q[112]$_DFFE_PP_/D``


Known limits
------------

The following was not done, or is done only in part:

- The seven units are laid out as separate designs and not assembled into one
  die. There is no top-level floorplan, routing between the units, or clock
  tree that balances the insertion delay of the units. The block timing takes
  the wires between the units as ideal and the clock insertion delays of the
  units as they are.
- Only the router's own design rule check and antenna check are run. The PDK's
  KLayout sign-off DRC and LVS are not run on the merged GDS, and no metal
  density fill is inserted.
- The routed netlists leave out the antenna diodes that the router inserted,
  while the extracted parasitics name them. The block timing warns and leaves
  out the load of those diodes.
- Parasitics are extracted once, with the PDK's one set of extraction rules
  of the flow, and the same wires are timed at both corners.
- The flow's static IR-drop estimate (at 1.2 V, with the default switching
  activity) is printed in the final report log of every unit but is not
  checked against a limit.
- The tie cells that synthesis shares across the unit boundaries enter each
  unit through ports, which are timed with the port budgets like any input.
