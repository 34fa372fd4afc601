Array beamformer synthesis
==========================

The beamformer (``enm_bf_top`` from ``rtl/enm_bf.f``) is synthesized by
``make synth-bf`` with the same script, corner and settings as the other two
blocks (see the Synthesis document of the HARQ block). It runs at the slow
corner of IHP SG13G2 (1.08 V, 125 °C) with the standard cell library and the
Liberty models of the SRAM macros, and the technology and cell LEF files give
the wire estimate. The seven units are kept as modules. The netlist, the
reports and ``summary.txt`` are written to ``build/synth-bf``. Synthesis builds
for 85% of the period and every report times against the full 10.417 ns.

The constraints are in ``syn/enm_bf.sdc`` and match those of the other blocks:
one clock ``clk`` of 10.417 ns, 0.20 ns setup and 0.05 ns hold uncertainty,
0.15 ns clock transition, input and output delays of 30% (maximum) and 5%
(minimum) of the period on every data port, ``sg13g2_buf_4`` driving the
inputs and 10 fF on the outputs. There are no timing exceptions.

``make synth-bf`` fails when the setup slack of the layout estimate or of the
netlist timing report is negative. At this revision both are met.

Results
-------

The figures below were measured by ``make synth-bf`` at the default effort on
the RTL of this revision.

.. list-table:: Beamformer at the slow corner
   :header-rows: 1

   * - Figure
     - Value
   * - cells (macros included)
     - 61,331
   * - registers
     - 12,315
   * - area
     - 1.66 mm² (six SRAM macros included)
   * - worst setup slack, layout estimate
     - +1.78 ns
   * - worst setup slack, netlist timing report
     - +0.48 ns (steering multiplier, ``mul_b`` to ``part_high``)
   * - total negative slack, netlist timing report
     - 0
   * - timed endpoints
     - 12,641
   * - endpoints with negative slack
     - 0

.. list-table:: Area and slack by unit
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Area (µm²)
     - Worst slack (ns)
   * - in
     - ``enm_bf_in``
     - 2,436
     - 42,660
     - +3.33
   * - line
     - ``enm_bf_line``
     - 699
     - 331,182
     - +1.64
   * - steer
     - ``enm_bf_steer``
     - 32,447
     - 876,126
     - +0.48
   * - engine
     - ``enm_bf_engine``
     - 8,358
     - 113,467
     - +1.73
   * - out
     - ``enm_bf_out``
     - 3,387
     - 59,181
     - +3.16
   * - meter
     - ``enm_bf_meter``
     - 12,610
     - 215,798
     - +1.46
   * - control
     - ``enm_bf_control``
     - 1,273
     - 20,047
     - +2.44
   * - ports
     - 
     - 
     - 
     - +2.33

The line holds the four 1,024 x 16 macros of the delay line and the steering
unit the two 512 x 64 macros of the tap banks. The macros' own clock-to-output
times (7.18 ns and 6.48 ns) leave +2.85 ns and +3.56 ns on their read paths,
because every macro output is registered before any logic. Most of the
steering unit's cells are the shadow table (128 x 32 bits) and the two
committed delay tables (2 x 128 x 8 bits), which stay in flops behind the RAM
wrapper because neither passes the 4,096-bit threshold of the macros. The one
net over the fanout and capacitance limits is the reset, which is not buffered
before placement.

Timing closure
--------------

The first netlist of the block missed the clock by 1.09 ns. Four groups of
paths failed, and each was fixed in the RTL without a change of schedule:

.. list-table::
   :header-rows: 1

   * - Path
     - First netlist
     - Fix
   * - engine, 16 x 16 products and the pair and group sums
     - -1.09 ns
     - four registered 8 x 8 partial products a lane, high, middle and low
       sums, the group sum split at bit 20 with a registered carry, and the
       rounding bias loaded with a beam's first group, so no carry chain
       passes 22 bits
   * - steering multiplier, 24 x 16
     - -1.02 ns
     - two registered 24 x 8 partial products and a registered sum, using
       one of the spare cycles between dependent Horner steps
   * - APB decode, ``paddr`` to ``pslverr``
     - -0.50 ns
     - address decode, value checks and strobed write values registered in
       the setup phase
   * - meter squarer
     - -0.23 ns
     - two registered 16 x 8 partial products

Two runs of the same steering RTL gave +1.00 ns and +0.48 ns on its worst
path, so the unit's margin is the smaller of the two.
