Doppler front end synthesis
===========================

The front end (``enm_fe_top`` from ``rtl/enm_fe.f``) is synthesized by
``make synth-fe`` with the same script, corner and settings as the HARQ block
(see the Synthesis document of the HARQ block). It runs at the slow corner of
IHP SG13G2 (1.08 V, 125 °C) with the standard cell library and the Liberty
models of the SRAM macros, and the technology and cell LEF files give the wire
estimate. The seven units are kept as modules. The netlist, the reports and
``summary.txt`` are written to ``build/synth-fe``. Synthesis builds for 85% of
the period and every report times against the full 10.417 ns.

The constraints are in ``syn/enm_fe.sdc`` and match those of the HARQ block:
one clock ``clk`` of 10.417 ns, 0.20 ns setup and 0.05 ns hold uncertainty,
0.15 ns clock transition, input and output delays of 30% (maximum) and 5%
(minimum) of the period on every data port, ``sg13g2_buf_4`` driving the
inputs and 10 fF on the outputs. There are no timing exceptions.

``make synth-fe`` fails when the setup slack of the layout estimate or of the
netlist timing report is negative. At this revision it fails on the netlist
report, as given below.

Results
-------

The figures below were measured by ``make synth-fe``.

.. list-table:: Front end at the slow corner
   :header-rows: 1

   * - Figure
     - Value
   * - cells (macros included)
     - 81,470
   * - registers
     - 13,766
   * - area
     - 2.43 mm² (macros 1.14 mm²)
   * - worst setup slack, layout estimate
     - +0.49 ns (``paddr`` to ``pslverr``)
   * - worst setup slack, netlist timing report
     - −0.58 ns
   * - total negative slack, netlist timing report
     - −2.87 ns
   * - timed endpoints
     - 14,175
   * - endpoints with negative slack
     - 21
   * - endpoints with less than +0.3 ns
     - 72

.. list-table:: Area and slack by unit
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Area (µm²)
     - Worst slack (ns)
     - Endpoints below zero
   * - ddc
     - ``enm_fe_ddc``
     - 12,532
     - 205,084
     - −0.00
     - 1
   * - ring
     - ``enm_fe_ring``
     - 1,284
     - 1,086,914
     - +2.01
     - 0
   * - corr
     - ``enm_fe_corr``
     - 12,207
     - 250,869
     - −0.38
     - 11
   * - sync
     - ``enm_fe_sync``
     - 33,332
     - 563,375
     - −0.10
     - 2
   * - resamp
     - ``enm_fe_resamp``
     - 15,196
     - 216,290
     - −0.58
     - 6
   * - out
     - ``enm_fe_out``
     - 3,358
     - 50,928
     - −0.08
     - 1
   * - control
     - ``enm_fe_control``
     - 3,535
     - 58,740
     - +1.02
     - 0

The worst slack of a unit is that of the paths that end in it. Output ports
have at least +0.53 ns in the netlist report, and the top level adds 26 cells.

.. list-table:: SRAM macros
   :header-rows: 1

   * - Macro
     - Count
     - Use
     - Clock to output (ns)
     - Slack at the output register (ns)
   * - ``RM_IHPSG13_1P_1024x64_c2_bm_bist``
     - 4
     - sample ring
     - 7.34
     - +2.69
   * - ``RM_IHPSG13_1P_1024x16_c2_bm_bist``
     - 1
     - replica
     - 7.18
     - +2.85

.. list-table:: Worst endpoint of each unit, netlist timing report
   :header-rows: 1

   * - Slack (ns)
     - Start
     - End
     - Logic between
   * - −0.58
     - ``u_resamp/u_farrow.horner_mu[10]``
     - ``u_resamp/u_farrow.g_horner[1].low_hi_q[23]``
     - one 16 x 8 unsigned product of a Horner step
   * - −0.38
     - ``u_corr/u_metric.metric[1]``
     - ``u_corr/u_metric.metric[35]``
     - 36-bit accumulation of the metric
   * - −0.10
     - ``u_sync/u_calc.u_mul.sum_q[1]``
     - ``u_sync/u_calc.u_mul.product[56]``
     - 60-bit negation of the serial product
   * - −0.08
     - ``u_out/u_rotator.z_q[31]``
     - ``u_out/u_rotator.z_q[31]``
     - one 32-bit angle iteration of the CORDIC
   * - −0.00
     - ``u_ddc/fifo_count[2]``
     - ``u_ddc/u_mixer.z_q[31]``
     - FIFO pop and the CORDIC's half-turn fold at its start
   * - +1.02
     - ``paddr[4]``
     - ``u_control/rep_count_q[10]``
     - APB decode
   * - +2.01
     - ``u_resamp/u_fetch.next_count[14]``
     - ring macro ``A_WEN``
     - slot arbitration

The other endpoints below zero are of the same kinds: the energy accumulator
of the correlator (``u_mac.acc_e``), the threshold sum (``u_metric.limit_q``),
the other Horner products and the serial product's negation.

Changes for timing
------------------

The first run of ``make synth-fe`` on the units as written gave −1.00 ns in
the netlist report, 128 endpoints below zero and −37.3 ns in all, with every
unit but the ring and control failing. Each path below was pipelined in the
RTL, keeping every output beat bit-exact, and synthesis was run again after
each group of changes. The changes added 1,020 registers and 3.1% of area.

.. list-table:: Pipelining
   :header-rows: 1

   * - Unit
     - Path before
     - Change
   * - all CORDICs (``enm_fe_cordic``)
     - iteration count decoded into a barrel shift and an angle table lookup
       ahead of the adders
     - one-hot shift select and the next table angle held in registers, and
       both directions formed before the sign selects one, so an iteration is
       one add and still 17 cycles
   * - ddc
     - FIFO pop logic into the 32-bit NCO subtraction
     - CARRIER taken at the pop and the phase stepped two cycles later from a
       difference held in a register
   * - ddc
     - 16 x 16 filter products, and the first-product select ahead of the
       38-bit accumulators
     - products formed as two 16 x 8 halves and summed a stage later, and the
       accumulators cleared when the result is taken
   * - corr
     - 16 x 16 squares of the window energy
     - two 16 x 8 halves, summed with the correlation terms, and the energy
       term added a stage after them
   * - corr
     - 18 x 18 metric multiplier, and the digit shift ahead of the 68-bit sum
     - two 18 x 9 halves, a stage for the sum of the halves and one for the
       shift, so the schedule grows from 19 to 23 steps
   * - sync
     - 16 x 16 chunk product, then the chunk shift, the 60-bit accumulation
       and the negation in one stage
     - two 16 x 8 halves, then a stage each for the sum, the shift, the
       accumulation and the sign, two cycles more for each multiplication
   * - resamp
     - Horner step with a 16 x 16 and a 15 x 17 product, a three-input add and
       a select ahead of the add of the next tap sum
     - four 16 x 8 products, their sums, the rounding bit and the carry each in
       a stage of their own, the carry cleared at the end of an output so the
       take needs no select, and the output rounding and saturation in two
       stages, so a Horner step takes 6 cycles within the 10 of a tap sum
   * - resamp
     - 32-bit age subtraction ahead of the readable test of the next window
       sample
     - only the low 14 bits subtracted, the high bits compared for equality
       with the count's high bits or those plus one
   * - out
     - sample handshake into the 32-bit phase addition
     - phase stepped two cycles after the sample from a sum held in a
       register

After these changes every multiplier of the front end is registered on its
inputs and its output. No stage forms a product wider than 16 x 16, and only
the tap products of the interpolator are that wide.

Open timing
-----------

The 21 endpoints still below zero in the netlist timing report each hold a
single operation between registers, a 16 x 8 product or one wide add, and the
layout estimate gives every register-to-register path of the front end more
than +1.3 ns. Synthesis spends the time that its layout estimate leaves for
area, so these operations come out as ripple structures, and the netlist
report, which takes wire loads by fan-out, finds them about 2 ns slower than
the estimate. The paths that fail move between builds as the RTL changes
elsewhere. A build aimed at 80% of the period (``make synth-fe
SYN_PERIOD_SHARE=0.8 SYN_REPORT_ONLY=1``) left 23 endpoints below zero and
−0.64 ns, so the share stays at 0.85. Shares of 0.75 and 0.65 were built as
0.8. Splitting these operations further would leave stages of 8 x 8 products
and 16-bit adds, and the divider's and the CORDICs' cycle counts of the
specification leave their single add a cycle. The netlist report is therefore
not met at this revision.

The worst path of the layout estimate runs from ``paddr`` to ``pslverr``
through the register decode, at +0.49 ns. The APB read data and error are
decoded from the address in the access cycle and meet the 30% port budgets in
the netlist report with +0.53 ns or more.

Not done
--------

No layout of the front end has been made, so no figure here includes
placement, clock tree or repair, and hold has not been timed. The netlist has
not been proved equivalent to the RTL and has not been simulated. These steps
exist for the HARQ block only.
