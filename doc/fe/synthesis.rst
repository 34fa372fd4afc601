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
netlist timing report is negative. At this revision both are met.

Results
-------

The figures below were measured at the default effort on the RTL of commit
4c75005 by the synthesis step of ``make pnr-fe``, which runs the settings of
``make synth-fe`` on the copy of ``rtl/`` and gave the netlist of the Doppler
front end layout document. ``make synth-fe`` on the same RTL wrote the same
netlist, byte for byte.

.. list-table:: Front end at the slow corner
   :header-rows: 1

   * - Figure
     - Value
   * - cells (macros included)
     - 88,862
   * - registers
     - 15,101
   * - area
     - 2.55 mm² (macros 1.14 mm²)
   * - worst setup slack, layout estimate
     - +0.55 ns
   * - worst setup slack, netlist timing report
     - +0.29 ns
   * - total negative slack, netlist timing report
     - 0
   * - timed endpoints
     - 15,510
   * - endpoints with negative slack
     - 0

.. list-table:: Area and slack by unit
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Area (µm²)
     - Worst slack (ns)
   * - ddc
     - ``enm_fe_ddc``
     - 13,119
     - 213,986
     - +1.15
   * - ring
     - ``enm_fe_ring``
     - 1,261
     - 1,086,794
     - +1.68
   * - corr
     - ``enm_fe_corr``
     - 13,059
     - 273,609
     - +0.61
   * - sync
     - ``enm_fe_sync``
     - 37,093
     - 617,423
     - +0.85
   * - resamp
     - ``enm_fe_resamp``
     - 16,758
     - 243,029
     - +0.29
   * - out
     - ``enm_fe_out``
     - 3,746
     - 56,551
     - +0.98
   * - control
     - ``enm_fe_control``
     - 3,802
     - 60,844
     - +0.46

The worst slack of a unit is that of the paths that end in it. Output ports
have at least +0.57 ns in the netlist report.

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
   * - +0.29
     - ``u_ring/newest_q[1]``
     - ``u_resamp/state[0]``
     - ring rule of the window's next sample against the ring's newest count,
       then the drop decision
   * - +0.46
     - ``paddr[3]``
     - ``u_control/formats_q[287]``
     - APB decode
   * - +0.61
     - ``u_corr/u_mac.prod_iq_q[1]``
     - ``u_corr/u_mac.term_q_q[23]``
     - difference of the two cross products of the correlation
   * - +0.85
     - ``u_sync/u_calc.u_mul.placed_valid_q``
     - ``u_sync/u_calc.u_mul.g_segment[0].part_q[19]``
     - partial product placed into a 20-bit segment
   * - +0.98
     - ``u_out/u_rotator.z_negative_q``
     - ``u_out/u_rotator.z_negative_q``
     - CORDIC angle half sum and its sign
   * - +1.15
     - ``u_ddc/u_filter.product_valid``
     - ``u_ddc/u_filter.acc_i_low[18]``
     - filter accumulator low half
   * - +1.68
     - ``u_resamp/u_fetch.next_count[1]``
     - ring macro ``A_WEN``
     - slot arbitration

Effort
------

On the RTL of release 1.0, ``make synth-fe SYN_EFFORT=high`` also met both
figures, with +0.15 ns in the netlist report (``u_sync/u_calc.state`` to
``u_sync/u_calc.start_low_q``, the state-decoded operand select ahead of a
24-bit add), +0.80 ns in the layout estimate and 0.4% more area. Before the
second round of changes below, the high effort gave −0.64 ns and 17 endpoints
below zero in the netlist report, against −0.58 ns and 21 endpoints at the
default effort, and failed on other paths (the tap and metric products rather
than the wide sums). The higher effort therefore buys layout estimate, not
netlist report, and the default effort stays. On release 1.0.1 the high
effort misses by 0.18 ns on two endpoints, and on commit 4c75005 by 0.22 ns on
two others (section "CORDIC iteration").

Changes for timing
------------------

The first run of ``make synth-fe`` on the units as written gave −1.00 ns in
the netlist report, 128 endpoints below zero and −37.3 ns in all, with every
unit but the ring and control failing. Each path below was pipelined in the
RTL, keeping every output beat bit-exact and the cycle counts of the CORDIC
(17) and the divider (61), and synthesis was run again after each group of
changes. The first round added 1,020 registers and 3.1% of area.

.. list-table:: First round
   :header-rows: 1

   * - Unit
     - Path before
     - Change
   * - all CORDICs (``enm_fe_cordic``)
     - iteration count decoded into a barrel shift and an angle table lookup
       ahead of the adders
     - one-hot shift select and the next table angle held in registers
   * - ddc
     - FIFO pop logic into the 32-bit NCO subtraction
     - CARRIER taken at the pop and the phase stepped later from a difference
       held in a register
   * - ddc
     - 16 x 16 filter products, and the first-product select ahead of the
       38-bit accumulators
     - products formed from parts and summed a stage later, and the
       accumulators cleared when the result is taken
   * - corr
     - 16 x 16 squares of the window energy
     - squares from parts, and the energy term added a stage after the
       correlation terms
   * - corr
     - 18 x 18 metric multiplier, and the digit shift ahead of the 68-bit sum
     - multiplier from parts, a stage for their sum and one for the shift
   * - sync
     - 16 x 16 chunk product, then the chunk shift, the 60-bit accumulation
       and the negation in one stage
     - parts, then a stage each for the sum, the shift and the accumulation
   * - resamp
     - Horner step with a 16 x 16 and a 15 x 17 product, a three-input add and
       a select ahead of the add of the next tap sum
     - parts, their sums, the rounding bit and the carry each in a stage of
       their own, the carry cleared at the end of an output so the take needs
       no select, and the output rounding and saturation in two stages
   * - resamp
     - 32-bit age subtraction ahead of the readable test of the next window
       sample
     - only the low 14 bits subtracted, the high bits compared for equality
       with the count's high bits or those plus one
   * - out
     - sample handshake into the 32-bit phase addition
     - phase stepped two cycles after the sample from a sum held in a
       register

After the first round the netlist report still showed −0.58 ns, −2.87 ns in
all and 21 endpoints below zero, while the layout estimate met with
+0.49 ns. Synthesis builds every operation in the smallest form that meets
its own layout estimate, which for a 16 x 8 product or an add of 32 bits or
more is a ripple structure that the netlist report, with wire loads by
fan-out, finds 1 to 2 ns slower. Splitting an operation by hand inside one
cycle is not reliable, because synthesis may join the halves again (it
rebuilt a carry-select divider step and an incrementer with a hand-made carry
as one chain each). The second round therefore puts a register into every
such operation, or takes its result from registers formed in earlier cycles
where the cycle budget of the unit allows it.

.. list-table:: Second round
   :header-rows: 1

   * - Unit
     - Path before
     - Change
   * - all CORDICs
     - 32-bit angle add and the sign that selects the next direction in one
       cycle, and one shift select driving both shifters
     - angle held as two 16-bit halves with the carry between them
       registered, its sign registered beside it (a compare resolves the
       pending carry), and one shift select register for each shifter
   * - divider (``enm_fe_divider``)
     - 33-bit trial subtraction ahead of the remainder select, one quotient
       bit a cycle
     - restoring steps in radix 4 of two cycles each, the low halves of the
       three trial subtractions in the first cycle and the high halves with
       the choice in the second, still 61 cycles
   * - all multipliers
     - 16 x 8 parts (corr, ddc, sync, resamp) and 18 x 9 halves (corr
       metric)
     - 8 x 8 quarters (9 x 9 in the metric unit), the outer two placed side
       by side and the inner two added when they are joined
   * - ddc
     - 38-bit accumulators, and the rounding add ahead of the saturation
     - accumulators in halves with the carry registered and the result taken
       a cycle later, cleared to the rounding half :math:`2^{14}`
   * - ddc
     - 32-bit NCO subtraction
     - difference in halves over two cycles, phase stepped three cycles after
       the pop
   * - ddc
     - 32-bit sample count step
     - count stepped in halves with its upper half plus one registered
   * - corr
     - 35- and 42-bit accumulations, 32-bit energy term
     - energy term as two 17-bit half sums, accumulators in halves with the
       carry registered, terms zero between samples so that no select
       precedes the accumulators, ``done`` one cycle later
   * - corr metric
     - 36-, 52- and 68-bit accumulations behind the target select
     - product routed to its target in a registered stage, accumulators
       (``enm_fe_corr_acc``) of 18-bit segments with registered carries, scale
       products issued first, schedule of 24 steps instead of 23
   * - sync
     - 60-bit accumulation and negation
     - sum in three 20-bit segments with registered carries, started at −1
       and inverted for a negative product
   * - sync
     - 48-bit start position sum
     - 24-bit halves with the carry registered
   * - sync
     - 32-bit add of a refined time
     - count and count less one in halves, registered in advance
   * - sync
     - 32-bit count increment
     - upper half plus one registered
   * - resamp
     - 37-bit tap accumulation
     - halves with the carry registered
   * - resamp
     - 31-bit Horner sum
     - halves over two cycles, so a Horner step takes 7 cycles
   * - resamp
     - output rounding add
     - rounding added in the low sum of the last Horner step
   * - resamp
     - 31-bit fraction sum and 32-bit count steps on the handshake paths
     - fraction sum in halves registered in advance, window and fetch counts
       stepped from registered halves
   * - out
     - 32-bit phase sum
     - formed in halves over two cycles
   * - control
     - replica load decode through the value checks of every register
     - replica write decoded from its address, the strobes and ENABLE alone

The second round added 1,075 registers and 3.2% of area to the 13,766
registers and 2.43 mm² left by the first. The correlator takes 2 more cycles per
processed sample, the sync unit 2 more per product, the resampler's Horner
step 1 more (hidden behind the tap sums) and the ddc 1 more per baseband
sample. The unit documents give the cycle counts.

The closest paths of the final build are a pairing difference, a product
difference, CORDIC iterations and count loads from the record, all between
+0.3 and +0.5 ns. Such paths move by a few tenths of a nanosecond between
builds as the RTL changes elsewhere, so a later change may bring one of them
below zero.

Sync refinement
---------------

The refinement of the reference arrival moved into the entry step of the sync
unit with a datapath of its own (see the Doppler front end sync unit
document). Before it, ``make synth-fe`` at 3 jobs gave −0.174 ns in the
netlist report on ``u_sync/u_calc.state`` to ``u_calc.start_high_q[23]`` and
−0.012 ns on ``u_hist.index`` to ``u_hist.distance[31]``. The first build with
the new datapath met, but with sync endpoints between +0.02 and +0.3 ns on the
paths below. Each was changed and synthesis run again, keeping every output
beat bit-exact and the cycle counts of the CORDIC, the divider and the
multiplier.

.. list-table:: Sync changes
   :header-rows: 1

   * - Path before
     - Change
   * - state-decoded base and addend ahead of the 24-bit start sum
     - base :math:`T_1` and first addend loaded with the product
       :math:`K \cdot a` and the carry cleared, so each step adds two
       registers and the registered carry
   * - entry select by the scan index ahead of the pairing difference, whose
       halves synthesis joined into a 32-bit ripple
     - entry count and the choice of the later time registered a state
       ahead, difference registered as a low half with its borrow and two
       upper halves, the borrow choosing in the compare cycle
   * - 46-bit difference :math:`\delta` of the refined times
     - 23-bit halves, the high one a cycle later with the registered borrow
   * - state-decoded divisor ahead of the divider's 17-bit triple sum
     - divisor registered in the state before each start
   * - state-decoded multiplier operand ahead of a 48-bit negation
     - operands registered as given, the magnitude formed chunk by chunk at
       issue
   * - 24-bit denominator :math:`q`, and one adder shared by synthesis
       between the vertex steps behind a state-decoded select
     - :math:`q` in halves over two cycles, and :math:`p`, :math:`q` and
       their parts in registers that follow the magnitudes every cycle
   * - decoded side gate ahead of the half-sample sums
     - product registered with its side gate, then added
   * - candidate select ahead of the 52-bit ratio compare
     - metric of the next candidate registered a cycle ahead

With these changes ``make synth-fe`` at 3 jobs gave +0.449 ns in the netlist
report (a CORDIC iteration of the output unit) and +0.752 ns in the layout
estimate for the front end, 88,117 cells and 15,099 registers. The worst sync
endpoint is its CORDIC at +0.69 ns, and every other sync path has +1.07 ns or
more, the start sum +1.15 ns and the pairing difference +2.0 ns. The worst
slack of the other units moved by up to 0.8 ns between these runs without a
change of their own. The CORDIC iteration (``enm_fe_cordic``), a 20-bit
ripple in all three of its users, went as low as −0.26 ns in the output unit
in one run, so it is the path most likely to fail after an unrelated change.

The resampler loads the fields of its start beat (data, start, cut and last)
in every check cycle, also in one that drops the record, because no beat is
pending in that state and ``samp.valid`` stays low on a drop. Before this
change the ring test, from the ring's newest count through the age compare
and the drop decision, drove the load enable of 35 registers, and one run gave
−0.32 ns in the netlist report on ``u_ring/newest_q[0]`` to
``u_resamp/samp_data[5]``.

CORDIC iteration
----------------

The x and y iteration of ``enm_fe_cordic`` was a 20-bit ripple in the netlist
of all three users, and its slack moved between −0.26 ns (output unit) and
+0.55 ns between builds with no change of its RTL. Each of the four adds of an
iteration (x and y, both directions) is now split into 10-bit halves in carry
select: the upper half is formed with and without a carry, and the carry of
the lower half chooses. The half sums are kept nets, so that synthesis cannot
join them into one ripple again, and the direction still chooses between the
finished sums last. The CORDIC's own testbench and every top-level test pass
bit for bit, and the CORDIC still takes 17 cycles.

On release 1.0.1, ``make synth-fe`` was run three times at the default effort
and 3 jobs, once with one job and once at ``SYN_EFFORT=high`` on the same RTL.
On commit 4c75005 it was run at the default effort within ``make pnr-fe`` and
on its own, which gave the same netlist, and once at ``SYN_EFFORT=high``. The
slack of an iteration is the worst over the endpoints ``x_q`` and ``y_q`` of
each CORDIC whose worst path starts at a register of that CORDIC.

.. list-table:: Slack of the CORDIC iteration by build (ns)
   :header-rows: 1

   * - Build
     - ddc
     - out
     - sync
     - Design, netlist report
   * - release 1.0.1, default effort, 3 jobs, runs 1 to 3
     - +2.59
     - +2.77
     - +2.67
     - +0.47, all three runs equal
   * - release 1.0.1, default effort, 1 job
     - +2.59
     - +2.77
     - +2.67
     - +0.47
   * - release 1.0.1, high effort, 3 jobs
     - +2.33
     - +2.17
     - +2.49
     - −0.18, 2 endpoints below zero
   * - release 1.0, default effort
     - +0.45
     - +0.45, −0.26 in one run
     - +0.69
     - +0.45
   * - commit 4c75005, default effort
     - +2.58
     - +2.92
     - +2.80
     - +0.29
   * - commit 4c75005, high effort
     - +2.28
     - +1.91
     - +2.55
     - −0.22, 2 endpoints below zero

On release 1.0.1 the three runs and the run with one job gave the same
netlist (88,787 cells), so the figures above come from the RTL and not from
the build. The sync unit's CORDIC has one more path into ``x_q`` and ``y_q``,
the load of an operand selected by the refinement's magnitude index, at
+1.59 ns on release 1.0.1 and +1.64 ns on commit 4c75005 (+1.43 ns at the high
effort). The high effort is not the project's setting (section "Effort"). On
release 1.0.1 its two failing endpoints are a square of the correlator's
window energy (−0.18 ns) and the registered angle sign of the output unit's
CORDIC, ``z_negative_q`` (−0.08 ns), whose 16-bit half sum is not part of the
carry-select iteration. On commit 4c75005 they are two products of the ddc's
filter from its coefficient register, ``u_filter.coef[2]`` to
``u_filter.part_i[48]`` (−0.22 ns) and to ``u_filter.part_q[15]``
(−0.02 ns). The x and y iteration keeps more than 1.9 ns in every build since
release 1.0.1.

Layout and netlist checks
-------------------------

No figure here includes placement, clock tree or repair, and synthesis times
setup only. The units are laid out and timed at both corners as described in
the Doppler front end layout document, and the netlist is proved equivalent to
the RTL and simulated from x as described in the Doppler front end netlist
document. ``make pnr-fe`` runs synthesis first with this timing check only
reported, because the routed layouts are timed with extracted wires.
