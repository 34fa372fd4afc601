Synthesis
=========

The whole design (``enm_harq_top`` from ``rtl/enm_harq.f``) is synthesized by
``make synth`` at the slow corner of IHP SG13G2 (1.08 V, 125 °C), with the
PDK's standard cell library and the Liberty models of the SRAM macros that
``enm_sram_tile`` places. The technology and cell LEF files give the wire
estimate, so no wire-load model is used. The seven units are kept as modules,
which gives the area of each unit and lets layout take them one at a time. The
netlist, the reports and a summary (``summary.txt``) are written to
``build/synth``. The tool that runs this step is named in the Tools document of
the tool folder, which also holds the synthesis script.

Constraints
-----------

The constraints are in ``syn/enm_harq.sdc`` and use standard SDC commands only,
so layout reads the same file.

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 10.417 ns (96 MHz)
   * - clock uncertainty
     - 0.20 ns setup, 0.05 ns hold
   * - clock transition
     - 0.15 ns
   * - input delay, every input but ``clk``
     - 3.125 ns maximum (30% of the period), 0.521 ns minimum (5%)
   * - output delay, every output
     - 3.125 ns maximum (30% of the period), 0.521 ns minimum (5%)
   * - input drive
     - ``sg13g2_buf_4``
   * - output load
     - 10 fF
   * - timing exceptions
     - none

The port budgets assume that the logic on the other side of a port takes at
most 30% of the period and at least 5% of it. Synthesis times setup only. The
minimum delays and the hold uncertainty are there for layout, which times hold
at the fast corner.

Settings
--------

The settings that are not constraints are in ``syn/synth.mk``.

.. list-table:: Synthesis settings
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - excluded cells
     - ``sg13g2_lgcp_1``, ``sg13g2_slgcp_1``, ``sg13g2_sighold``,
       ``sg13g2_dfrbp_2``
     - the same cells are left out by the layout flow's platform for this PDK
   * - register polarity
     - every register holds the value of its RTL signal, never the complement
     - equivalence checks and netlist simulations compare registers with the
       RTL
   * - period share
     - 0.85
     - see below

Synthesis builds for 85% of the clock period (8.85 ns), while every report
times against the full 10.417 ns. Synthesis judges its netlist by an estimate of
the layout (placement, clock tree, buffers at the ports) and otherwise trades
all spare time for area. The timing report of the written netlist instead takes
ideal clocks and wire loads from the size of the die, which is pessimistic for
short local nets. Built for the full period, the estimate met the clock with
0.04 ns to spare while that report showed 745 endpoints below zero, the worst at
-1.94 ns (``make synth SYN_PERIOD_SHARE=1 SYN_REPORT_ONLY=1``). At 0.85 both
figures are met for less than 0.01% more area, and layout keeps time for its
own repair.

``make synth`` fails when either figure is negative. ``SYN_REPORT_ONLY=1``
writes the same reports without failing.

Results
-------

The figures below were measured by ``make synth`` on release 1.0. Release
1.0.1, which changes the manager's read of the received mask and the control
unit's APB access after reset, was synthesized again by ``make synth``: 120,493
cells (23,663 registers), 5.70 mm², a worst setup slack of +0.82 ns in the
netlist timing report and +1.64 ns in the layout estimate, and no failing
endpoint.

.. list-table:: Whole design at the slow corner
   :header-rows: 1

   * - Figure
     - Value
   * - cells (macros included)
     - 120,569
   * - registers
     - 23,640
   * - area
     - 5.70 mm² (macros 3.68 mm²)
   * - worst setup slack, layout estimate
     - +1.58 ns
   * - worst setup slack, netlist timing report
     - +0.39 ns
   * - timed endpoints
     - 25,083
   * - endpoints with negative slack
     - 0

.. list-table:: Area by unit
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Area (µm²)
     - Worst slack (ns)
   * - ingest
     - ``enm_ingest``
     - 1,454
     - 221,098
     - +0.85
   * - soft-buffer manager
     - ``enm_sbm``
     - 13,576
     - 2,914,936
     - +0.97
   * - Viterbi core
     - ``enm_vit_core``
     - 33,132
     - 1,221,725
     - +0.56
   * - list extension
     - ``enm_list``
     - 23,263
     - 416,158
     - +0.72
   * - feedback and output
     - ``enm_feedback``
     - 19,437
     - 321,144
     - +0.39
   * - transmit
     - ``enm_transmit``
     - 28,387
     - 586,289
     - +2.72
   * - control
     - ``enm_control``
     - 1,130
     - 16,468
     - +1.76

The worst slack of a unit is that of the paths that end in it. Output ports
have at least +1.95 ns. The top level adds 190 buffers, inverters and tie cells.

Macros
------

Every macro output is registered in the RAM wrapper before any logic, so the
path from a macro holds only its clock-to-output time and the wire to that
register.

.. list-table:: SRAM macros
   :header-rows: 1

   * - Macro
     - Count
     - Use
     - Clock to output (ns)
     - Slack at the output register (ns)
   * - ``RM_IHPSG13_1P_1024x64_c2_bm_bist``
     - 10
     - soft buffers
     - 7.34
     - +2.69
   * - ``RM_IHPSG13_1P_256x32_c2_bm_bist``
     - 1
     - process table
     - 5.19
     - +4.84
   * - ``RM_IHPSG13_1P_1024x8_c2_bm_bist``
     - 4
     - ingest staging banks
     - 7.12
     - +2.91
   * - ``RM_IHPSG13_1P_256x64_c2_bm_bist``
     - 7
     - Viterbi checkpoints (3) and traceback memory (4)
     - 5.22
     - +4.82
   * - ``RM_IHPSG13_1P_1024x32_c2_bm_bist``
     - 1
     - transmit payload slots
     - 7.32
     - +2.72

Worst paths
-----------

.. list-table:: Worst endpoints
   :header-rows: 1

   * - Slack (ns)
     - Start
     - End
   * - +0.39
     - ``u_list/u_pathbuf.stage_word_q[13]``
     - ``u_feedback/u_crc.release_rank_q[0]``
   * - +0.40
     - ``u_list/u_pathbuf.stage_word_q[13]``
     - ``u_feedback/u_crc.release_pass_q``
   * - +0.50
     - ``u_list/u_pathbuf.stage_word_q[13]``
     - ``u_feedback/u_crc.release_valid_q``
   * - +0.56
     - ``u_vit_core/state_q[0]``
     - ``u_vit_core/u_fetch.req_left_q[8]``
   * - +0.72
     - ``u_list/lane_q[0]``
     - ``u_list/u_pathbuf.chain_bits_q[105]``
   * - +0.85
     - ``u_ingest/emit_llr[0]``
     - ``u_ingest/prod_mag[14]``

The CRC check of a candidate word in the feedback unit, the fetch request count
of the Viterbi core and the path buffer write of the list extension are the
deepest paths. Built for the full period, the netlist report shows these paths
below zero, together with the add-compare-select paths of the Viterbi core
(``u_acs.group_q`` to ``u_acs.pm_part_q``) and the buffer ages of the
soft-buffer manager.
