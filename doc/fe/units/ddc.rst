Down-conversion unit
====================

The down-conversion unit (``enm_fe_ddc``) takes the real converter samples
from ``s_adc``, mixes each one to complex baseband with the serial CORDIC,
filters the mixer output with a 48-tap low-pass filter and keeps every fourth
filter output. Each baseband sample leaves on ``enm_fe_bb_if`` as {Q, I} with
its 32-bit sample count. The arithmetic is the one given in the fixed-point
section of the specification, section "Down-conversion (ddc)", and the unit
reproduces it bit for bit.

The unit works on one input sample at a time. A sample leaves the input FIFO,
is rotated in 17 cycles and is shifted into the filter's delay line. Every
fourth sample then starts a filter pass, and the unit takes no further sample
until the pass has ended and its result has been accepted on the output. A
stall of the ring therefore holds the unit, and the converter samples that
arrive meanwhile wait in the FIFO.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Type
     - Use
   * - ``clk``, ``rst_n``
     - input
     - clock and synchronous reset, active low
   * - ``s_adc``
     - ``enm_axis_if.sink`` (DataW 16, UserW 1)
     - converter samples, ``tuser`` and ``tlast`` are ignored
   * - ``bb``
     - ``enm_fe_bb_if.source``
     - baseband samples with their count and stale flag
   * - ``ctrl``
     - ``enm_fe_ctrl_if.ddc``
     - CARRIER, sample count load, next count, OVERRUN event

Datapath
--------

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - Work
   * - input FIFO
     - four entries of 16 bits, written in the cycle a beat arrives
   * - NCO
     - holds the negated phase :math:`-\phi_m`. CARRIER is registered when a
       sample leaves the FIFO, the difference is formed in 16-bit halves over
       the next two cycles, and the phase steps three cycles after the pop.
   * - mixer
     - ``enm_fe_cordic`` in rotation mode (W = 18) on :math:`(4 x_m, 0)`,
       started in the cycle the sample leaves the FIFO
   * - rounding
     - :math:`(v + 4) \ggg 3` on both outputs, written into the delay line
       in the cycle the CORDIC is done
   * - tap select
     - one delay line entry of each rail and the tap's coefficient,
       registered as the multiplier inputs
   * - multiply
     - the sample and the coefficient split into a signed high and an
       unsigned low byte, four 8 x 8 quarters per rail, registered
   * - product
     - the outer quarters side by side plus the two inner ones, 32 bits per
       rail, registered
   * - accumulate
     - two 38-bit accumulators, each a 19-bit low and a 19-bit high half with
       the carry between them registered, cleared to :math:`2^{14}` when the
       result is taken
   * - output
     - shift by 15 and saturation to 16 bits, then the output register and
       its count

The delay line is 48 entries of two 16-bit values in flops (1,536 bits) and is
cleared by reset. It shifts only when a new mixer output arrives, so a filter
pass reads the 48 newest values through a 48-way select driven by the tap
counter. The NCO keeps the negated phase so that the CORDIC's angle input
comes straight from a register.

No path holds more than one 8 x 8 multiply or one add, and the widest add is
the three-input join of the quarters over 24 bits. The high half of an
accumulator takes the last carry one cycle after the last product, so the
result is taken two cycles after it. The 38-bit accumulator range covers any
filter (48 products of 32 bits). Because the accumulators start from the
rounding half :math:`2^{14}`, and the output saturation tests the top bits of
the shifted sum instead of comparing, the output stage holds no adder.

Cycle counts
------------

The counts below are from the cycle in which a sample leaves the FIFO.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - sample leaves the FIFO, CORDIC start, CARRIER registered
     - 0
   * - NCO phase stepped
     - 3
   * - CORDIC done, delay line write
     - 17
   * - next sample may leave the FIFO, when no pass starts
     - 18
   * - filter pass, one tap a cycle on both rails
     - 19 to 66
   * - filter result registered (``filter_done``)
     - 72
   * - ``bb.valid`` rises with the baseband sample
     - 73
   * - next sample may leave the FIFO, when ``bb.ready`` is high at 73
     - 74

A beat that finds the FIFO empty and the unit idle leaves the FIFO in the
next cycle. With a full FIFO and ``bb.ready`` high, a baseband sample takes
128 cycles (three samples of 18 cycles and one of 74), well inside the 3,840
cycles of four input samples at the design rate. ``bb.ready`` is high at
once for an even count, while an odd count waits for the ring's write slot,
so the fourth sample of a group can take up to 77 cycles. These counts
follow from the pipeline.

Input FIFO and OVERRUN
----------------------

``s_adc.tready`` is driven by ``rst_n`` alone, so it is low in reset and high
in the first cycle after it. A beat is written into the FIFO unless the FIFO
holds four samples in that cycle. Such a beat is dropped and
``ctrl.ev_overrun`` pulses in the next cycle. A sample that leaves the FIFO
in the same cycle does not make room for the beat. A dropped beat is not an
input sample of the arithmetic, so it advances neither the NCO nor the
decimation phase.

Sample count
------------

A counter holds the count that the next baseband sample will carry and
drives ``ctrl.next_count``. The output register takes it when a filter pass
ends (cycle 72 above), and the counter then advances by one. A
``ctrl.count_load`` pulse writes ``ctrl.count_value`` into the counter. A load
in the same cycle as the end of a pass leaves that sample with the old count
and applies to the sample after it. A sample already waiting on the output
keeps its count. The count starts at 0 after reset and wraps modulo
:math:`2^{32}`. It is kept as two 16-bit halves, with the upper half plus one
registered beside it, so a step adds 16 bits.

``bb.stale`` marks a sample whose count is of the numbering before the last
load, so that the ring leaves it out of its fill. It is registered with the
sample at the end of a pass, set when ``ctrl.count_load`` is high in that
cycle and clear otherwise. A load that comes while a sample waits on the
output sets it. The flag is cleared by reset and is meaningful only while
``bb.valid`` is high. Because the unit holds one sample at a time, at most one
stale sample follows a load, and it leaves before any sample of the new
numbering.

Design tables
-------------

``scripts/fe_design.py`` designs the filter and the resampler's Farrow
interpolator, writes ``rtl/fe/pkg/enm_fe_tables_pkg.sv`` and exports the
same integer tables to the bit-exact model. Its ``--check`` mode fails when
the package differs from the generated text. The figures below are printed
by ``make fe-tables-report``.

The low-pass filter is a weighted least-squares design of 48 symmetric taps
at 96 kHz, with a passband to 8 kHz and a stopband from 16 kHz. The taps are
rounded to 16 bits and the centre pair takes the rounding error, so the sum of
the taps is exactly :math:`2^{16}`.

.. list-table:: Filter, rounded taps
   :header-rows: 1

   * - Figure
     - Value
   * - passband ripple, 0 to 8 kHz, peak to peak
     - 0.028 dB
   * - passband error against a flat response, mean square
     - -67.9 dB
   * - stopband rejection, 16 to 48 kHz
     - 64.3 dB

The Farrow coefficients are fitted by least squares over the fraction and a
flat band of +-8 kHz at 24 kHz together, divided by the CORDIC gain
:math:`G = 1.646760` of the rotator and rounded to 16 bits with 14 fraction
bits. The error is the error power of the interpolated signal relative to the
signal power, for a flat band, at the worst fraction.

.. list-table:: Farrow interpolator, worst error over the fraction, rounded
   coefficients
   :header-rows: 1

   * - Taps
     - Order 3
     - Order 4
     - Order 5
   * - 8
     - -47.6 dB
     - -48.2 dB
     - -48.2 dB
   * - 10
     - -48.6 dB
     - -58.6 dB
     - -58.6 dB
   * - 12
     - -48.6 dB
     - -67.3 dB
     - -68.5 dB

The interpolator uses 10 taps and order 4. Its worst error of -58.6 dB leaves
13.6 dB to the chain's 45 dB target for the filter above and the rotator, and
the script requires at most -55 dB. The same coefficients on the integer
datapath of the specification, with 4,000 random positions on a sum of 256
in-band tones, give -60.0 dB. Eight taps cannot reach the target with margin
at any order, and 12 taps would need 20% more multiplies for each output
sample.

Checks
------

``dv/fe/bind/enm_fe_ddc_chk.sv`` is bound to the unit and asserts that
``s_adc.tready`` follows the reset, that the FIFO never overflows or
underflows, that OVERRUN pulses exactly for a beat that found the FIFO full,
that only one sample is in flight, that a filter result never overwrites a
waiting output, and that ``bb.valid`` holds with stable data and count until
``bb.ready``. It follows the numbering apart from the counter (0 after reset
or the loaded value, then one up for each completed sample) and asserts that
every sample leaves with that count, that ``bb.stale`` is set exactly for a
sample completed in the cycle of a load or waiting when a load comes and is
otherwise stable while the sample waits, and that a stale sample is never
offered after a sample of the new numbering was taken.
``enm_fe_cordic_chk.sv`` and ``enm_fe_divider_chk.sv`` are bound to every
CORDIC and divider and assert that ``done`` comes exactly 17 and 61 cycles
after an uninterrupted start, and never otherwise.

The CORDIC and the divider have a testbench of their own
(``dv/fe/unit/cordic``, run by ``make test-fe-cordic``), which compares both
CORDIC modes (W = 18) and the 60 by 32-bit divider, including zero divisors,
with a reference written from the specification on 3,000 random operands of
each kind per seed. The down-conversion unit has no testbench of its own in
the repository.
