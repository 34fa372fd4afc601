Doppler front end layout
========================

The front end is laid out on IHP SG13G2 unit by unit, with the flow,
configuration and hooks of the HARQ block (see the Layout document of the HARQ
block). Each of the seven unit modules of the synthesized netlist
(``enm_fe_ddc``, ``enm_fe_ring``, ``enm_fe_corr``, ``enm_fe_sync``,
``enm_fe_resamp``, ``enm_fe_out`` and ``enm_fe_control``) is taken as a design
of its own and placed, clock-tree synthesized and routed by the stock
OpenROAD-flow-scripts flow at its full size. No unit is reduced in width or
depth for layout. The front end has about 89,000 cells, past the 40,000 up to
which a block is laid out whole, so it is split by unit as the HARQ block is.
Timing is signed off at the slow corner (1.08 V, 125 °C) and the fast corner
(1.32 V, -40 °C, macros at -55 °C) with parasitics extracted from the routed
wires, at the clock of 10.417 ns (96 MHz).

``make pnr-fe`` runs the steps of ``make pnr`` on the front end: synthesis
(``make synth-fe`` with its timing check only reported), the seven layouts two
at a time with three threads each, the timing of the whole block from the
routed units, the results tables, the equivalence proofs and the gate-level
tests of the Doppler front end netlist document. It fails if any of these
fails. Each step also has a target of its own: ``make layout-fe`` lays out every
unit, ``make layout-fe-UNIT`` one unit (for example
``make layout-fe-enm_fe_sync``), ``make layout-block-fe`` times the block and
``make layout-report-fe`` prints the tables and fails on a miss, as
``make layout-report`` does. It also fails unless the ring holds four SRAM
macros and the correlator one. Synthesis reads a copy of ``rtl/`` that
``make pnr-fe`` takes when it starts (see the Doppler front end netlist
document). The layouts are written under ``build/layout-fe``
in the folders of the HARQ block's layout (``results/ihp-sg13g2/UNIT/base``
and ``reports/ihp-sg13g2/UNIT/base``).

Configuration
-------------

The front end is laid out from ``syn/layout/config.mk`` and its hooks, the same
files as the HARQ block, so the flow settings, the power grid with its macro
stripes and the floorplan hooks are those of the HARQ block's Layout document.
The flow reads ``syn/enm_fe.sdc``, the constraints of ``make synth-fe``, which
the layout target passes as ``SDC_FILE``. The RAM wrapper maps the sample ring
and the replica RAM to the PDK's SRAM macros, and synthesis keeps them as
macros: four ``RM_IHPSG13_1P_1024x64_c2_bm_bist`` in the ring and one
``RM_IHPSG13_1P_1024x16_c2_bm_bist`` in the correlator.

Constraints
-----------

The constraints are those of the Doppler front end synthesis document. Every
data input, ``rst_n`` included, has a maximum input delay of 3.125 ns and a
minimum input delay of 0.521 ns, and every output has a maximum output delay of
3.125 ns and a minimum output delay of 0.521 ns. For a unit, every port other
than ``clk`` gets the same budgets, so a path between two units is split into
two budgets of which each unit gets 70% of the period.

The only timing exception is the one of the HARQ block: the recovery and
removal checks of the register reset pins are left out of the floorplan's
setup repair, because the reset tie net is not buffered before placement, and
are timed from placement on. The SDC gives the reason.

Units and sizes
---------------

.. list-table:: Unit floorplans
   :header-rows: 1

   * - Unit
     - Macros
     - Die or utilization
     - Reason
   * - ``enm_fe_ring``
     - four 1024x64 (sample ring)
     - 1,900 µm by 1,100 µm
     - the macros are 784 µm by 336 µm and fit two by two with their halos,
       and the cells are few
   * - ``enm_fe_corr``
     - one 1024x16 (replica)
     - 900 µm by 850 µm
     - 0.19 mm² of cells beside one macro of 237 µm by 336 µm and its halo
   * - ``enm_fe_ddc``, ``enm_fe_sync``, ``enm_fe_resamp``, ``enm_fe_out``,
       ``enm_fe_control``
     - none
     - 45% utilization
     - leaves room for the hold buffers, which bring the final utilization to
       about 50%

Hold is repaired after the clock tree and again after global routing with a
margin of 0.2 ns. The repair after the clock tree adds between 153
(``enm_fe_control``) and 5,239 (``enm_fe_sync``) hold buffers per unit, most of
them at registers that take a unit input, whose minimum delay of 0.521 ns is
counted from the clock at the port.

Block timing
------------

``make layout-block-fe`` reads the top module of the synthesized netlist with
the seven routed unit netlists in its place, annotates each unit with its
extracted parasitics, applies ``syn/enm_fe.sdc`` to the block's ports and times
the block at both corners with propagated clocks, as ``make layout-block``
does for the HARQ block. This times the paths between units as whole paths.
The wires between the units are taken as ideal.

Results
-------

The tables below were printed by ``make layout-report-fe`` within one run of
``make pnr-fe`` on the RTL of commit 4c75005: synthesis of 88,862 cells from
the copy of ``rtl/``, the seven layouts from that one netlist, two at a time
with three threads each, then the block timing. Every unit is routed with no
router violation and no unrouted net, holds the macros it must hold, and meets
setup and hold at both corners at 10.417 ns. The cell count includes the
buffers, hold buffers and clock-tree cells of layout, and leaves out fill and
tap cells. The area is that of the cells and macros, and the utilization is
that area over the core area. Each layout took 51 to 113 seconds, and the
whole run of ``make pnr-fe`` took 532 seconds.

The worst setup slack of a unit is often on a path from a port, timed with the
port budget. In every unit but ``enm_fe_ddc`` it is a path from an input port
to an output port, which takes both port budgets. The closest are
``enm_fe_resamp`` (+0.793 ns, ``stat.newest`` to ``rd.req``) and
``enm_fe_control`` (+0.976 ns, ``paddr`` to ``pslverr``). The second table
gives the worst path between registers or macros. In the block, the worst
setup slack at the slow corner ends at the output ``pslverr`` (+0.818 ns), and
the worst hold slack is a write data bit of the ring into its macro
(+0.168 ns, fast), the same path as in the ring's own layout.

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
   * - ``enm_fe_ddc``
     - 16,494
     - 0
     - 725 x 725
     - 237,735
     - 50.1%
     - +4.411
     - +6.108
     - +0.318
     - +0.190
     - 0
     - 0
   * - ``enm_fe_ring``
     - 2,307
     - 4
     - 1900 x 1100
     - 1,096,955
     - 55.9%
     - +2.663
     - +3.410
     - +0.243
     - +0.168
     - 0
     - 0
   * - ``enm_fe_corr``
     - 15,256
     - 1
     - 900 x 850
     - 290,538
     - 42.0%
     - +2.380
     - +3.320
     - +0.235
     - +0.186
     - 0
     - 0
   * - ``enm_fe_sync``
     - 46,606
     - 0
     - 1207 x 1207
     - 689,554
     - 50.4%
     - +3.292
     - +3.678
     - +0.252
     - +0.187
     - 0
     - 0
   * - ``enm_fe_resamp``
     - 20,238
     - 0
     - 770 x 770
     - 268,272
     - 49.8%
     - +0.793
     - +2.641
     - +0.271
     - +0.190
     - 0
     - 0
   * - ``enm_fe_out``
     - 4,818
     - 0
     - 390 x 390
     - 64,106
     - 51.5%
     - +2.982
     - +3.559
     - +0.405
     - +0.195
     - 0
     - 0
   * - ``enm_fe_control``
     - 4,963
     - 0
     - 403 x 403
     - 68,704
     - 51.6%
     - +0.976
     - +2.726
     - +0.402
     - +0.193
     - 0
     - 0

.. list-table:: Worst register-to-register paths
   :header-rows: 1

   * - Unit
     - Check
     - Slack (ns)
     - Start
     - End
   * - ``enm_fe_ddc``
     - setup, slow
     - +4.411
     - ``u_filter.part_i[35]$_DFF_P_/Q``
     - ``u_filter.product_i[31]$_DFF_P_/D``
   * - ``enm_fe_ddc``
     - hold, fast
     - +0.190
     - ``u_filter.line_q[0][1]$_SDFFE_PP0P_/Q``
     - ``u_filter.line_q[0][1]$_SDFFE_PP0P_/D``
   * - ``enm_fe_ring``
     - setup, slow
     - +3.045
     - ``u_ram.g_macro.g_rows[3].g_cols[0].u_tile.g_1024x64.u_macro/A_DOUT[11]``
     - ``u_ram.g_macro.tile_q[203]$_DFF_P_/D``
   * - ``enm_fe_ring``
     - hold, fast
     - +0.168
     - ``hold_q[31]$_DFFE_PP_/Q``
     - ``u_ram.g_macro.g_rows[1].g_cols[0].u_tile.g_1024x64.u_macro/A_DIN[31]``
   * - ``enm_fe_corr``
     - setup, slow
     - +3.354
     - ``u_mac.r_i_q[2]$_DFFE_PP_/Q``
     - ``u_mac.part_iq_hi_q[14]$_DFFE_PP_/D``
   * - ``enm_fe_corr``
     - hold, fast
     - +0.186
     - ``u_mac.part_iq_lo_q[2]$_DFFE_PP_/Q``
     - ``u_mac.prod_iq_q[2]$_DFFE_PP_/D``
   * - ``enm_fe_sync``
     - setup, slow
     - +3.750
     - ``u_calc.u_mul.placed_valid_q$_SDFF_PP0_/Q``
     - ``u_calc.u_mul.carry_q[0]$_SDFF_PP0_/D``
   * - ``enm_fe_sync``
     - hold, fast
     - +0.187
     - ``u_calc.u_refine.fraction[9]$_DFFE_PP_/Q``
     - ``u_calc.u_refine.fraction[9]$_DFFE_PP_/D``
   * - ``enm_fe_resamp``
     - setup, slow
     - +2.484
     - ``u_farrow.horner_mu[2]$_DFFE_PP_/Q``
     - ``u_farrow.g_horner[1].high_ll_q[14]$_DFFE_PP_/D``
   * - ``enm_fe_resamp``
     - hold, fast
     - +0.190
     - ``u_fetch.buffer[2][9]$_DFF_P_/Q``
     - ``window[297]$_DFFE_PP_/D``
   * - ``enm_fe_out``
     - setup, slow
     - +3.596
     - ``u_rotator.g_dir_rotate.z_negative_q$_DFFE_PP_/Q``
     - ``u_rotator.g_dir_rotate.z_negative_q$_DFFE_PP_/D``
   * - ``enm_fe_out``
     - hold, fast
     - +0.195
     - ``header[0][0]$_DFFE_PP_/Q``
     - ``bb_data[0]$_DFFE_PP_/D``
   * - ``enm_fe_control``
     - setup, slow
     - +4.326
     - ``rep_count_q[1]$_SDFFE_PP0P_/Q``
     - ``formats_q[152]$_SDFFE_PP0P_/D``
   * - ``enm_fe_control``
     - hold, fast
     - +0.193
     - ``formats_q[205]$_SDFFE_PP0P_/Q``
     - ``formats_q[205]$_SDFFE_PP0P_/D``

.. list-table:: Whole block from the routed units
   :header-rows: 1

   * - Check
     - Worst slack (ns)
     - Worst register path (ns)
     - Start
     - End
   * - setup, slow
     - +0.818
     - +2.484
     - ``u_resamp/u_farrow.horner_mu[2]$_DFFE_PP_/Q``
     - ``u_resamp/u_farrow.g_horner[1].high_ll_q[14]$_DFFE_PP_/D``
   * - setup, fast
     - +2.665
     - +6.995
     - ``u_resamp/u_farrow.horner_mu[2]$_DFFE_PP_/Q``
     - ``u_resamp/u_farrow.g_horner[1].high_ll_q[14]$_DFFE_PP_/D``
   * - hold, slow
     - +0.408
     - +0.418
     - ``u_ring/hold_q[18]$_DFFE_PP_/Q``
     - ``u_ring/u_ram.g_macro.g_rows[0].g_cols[0].u_tile.g_1024x64.u_macro/A_DIN[18]``
   * - hold, fast
     - +0.168
     - +0.168
     - ``u_ring/hold_q[31]$_DFFE_PP_/Q``
     - ``u_ring/u_ram.g_macro.g_rows[1].g_cols[0].u_tile.g_1024x64.u_macro/A_DIN[31]``

Known limits
------------

The limits of the HARQ block's layout hold here as well:

- The units are laid out as separate designs and not assembled into one die,
  so there is no top-level floorplan, routing between units or balanced clock
  tree, and the block timing takes the wires between units as ideal.
- Only the router's own design rule and antenna checks are run. The PDK's
  KLayout DRC and LVS are not run on the merged GDS, and no metal fill is
  inserted.
- Parasitics are extracted once with the flow's extraction rules, and the same
  wires are timed at both corners.
- The routed netlists leave out the antenna diodes that the router inserted
  (in this run twelve, in ``enm_fe_corr``, ``enm_fe_out``, ``enm_fe_ring`` and
  ``enm_fe_sync``, ten of them on unit inputs and two on internal nets of the
  ring), while the extracted parasitics name them. The block timing warns and
  leaves out the load of those diodes, and warns that 12 nets have no
  parasitics. It also warns that 979 loads of 934 nets of ``enm_fe_sync`` are
  not joined to their drivers by resistors in its parasitics, which was not
  looked into further.
- The static IR-drop estimate of the flow is printed in the final report log of
  every unit and is not checked against a limit.
- The tie net of the register reset pins, and the other constants that
  synthesis shares across unit boundaries, enter each unit through ports
  (``_port0_`` and on) and are timed with the port budgets, with 3.125 ns of
  input delay on a net that is a constant. In this run the worst recovery
  check of every unit keeps more slack than the unit's worst path, at least
  +3.42 ns (``enm_fe_ring``).
