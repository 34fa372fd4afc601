Array beamformer microarchitecture
==================================

The beamformer is seven units under ``enm_bf_top``. Frames flow from the
receiver into the delay line, the engine reads the line and the active tap
bank once per frame and hands eight beam samples to the output unit, and the
meter squares what the engine reads and computes. Nothing in the chain waits
for ``m_beam``: the output FIFO is the only elastic store, and a group that
finds no place in it is dropped whole at its pass start. The steering
generator works on its own bank beside this chain and meets it only at a swap.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - in
     - ``enm_bf_in``
     - framing check, alignment after ENABLE, two frame buffers, overrun
       decision at a frame's first beat, write of a frame into the line
   * - line
     - ``enm_bf_line``
     - four delay line banks, frame index, fill count
   * - steer
     - ``enm_bf_steer``
     - shadow steering table and masks, tap generator, two tap banks, two
       committed delay and mask sets, swap
   * - engine
     - ``enm_bf_engine``
     - pass sequencer and take, four multiply-accumulate lanes, rounding and
       saturation, clip flag
   * - out
     - ``enm_bf_out``
     - group places, drop decision, discontinuity mark, output FIFO, m_beam
   * - meter
     - ``enm_bf_meter``
     - squares of channel and beam samples, window sums, latch, sequence
       count
   * - control
     - ``enm_bf_control``
     - APB4 registers, counters, interrupt causes, ``irq``

Interfaces
----------

The units talk only through the six interfaces below, each instantiated once
in ``enm_bf_top`` under the name given. Every unit sees them through its own
modport, and the bound checkers through ``monitor``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Interface
     - From, to
     - Carries
   * - ``ctrl``
     - ``enm_bf_ctrl_if``
     - control to every unit and back
     - ENABLE and its rise, the COMMIT pulse, the shadow masks, the meter
       window, the shadow table port, meter results, status and the event
       pulses counted by the control unit
   * - ``line_wr``
     - ``enm_bf_line_wr_if``
     - in to line
     - one sample a cycle, channel 0 first, ``last`` on channel 15
   * - ``line_rd``
     - ``enm_bf_line_rd_if``
     - engine to line and back
     - a read of four consecutive samples of one channel with a lane enable
       each, the data three cycles later, the newest frame index and the fill
   * - ``pass``
     - ``enm_bf_pass_if``
     - engine to in, out, meter and steer
     - a frame waiting (``ready``), the take, ``running`` and the beam mask
       captured at the take
   * - ``tap``
     - ``enm_bf_tap_if``
     - steer to engine and back
     - the active bank, the committed beam mask, the swap, tap word reads
       (two cycles) and the integer delay of a pair
   * - ``beam``
     - ``enm_bf_beam_if``
     - engine to out and meter
     - one beam sample with its index and clip flag

Pass schedule
-------------

Cycles are counted from the take :math:`P` of a pass and from the first write
cycle :math:`W` of its frame. The engine issues the read of beam :math:`b`,
channel :math:`c` and tap group :math:`g` in cycle :math:`P + 64b + 4c + g`,
the same for every mask and configuration, so every later event of the pass
is at a fixed offset.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - :math:`W` to :math:`W + 15`
     - channel :math:`c` written into the line in :math:`W + c`
   * - :math:`P \geq W + 16`
     - take: frame index, fill, active set and beam mask captured, a FIFO
       place reserved or the group dropped
   * - :math:`P` to :math:`P + 511`
     - running, one line read and one tap word read issued a cycle
   * - :math:`P + 64b + 74`
     - beam :math:`b` enters the FIFO when enabled and placed, clip event
   * - :math:`P + 64b + 75`
     - beam :math:`b` accepted at the earliest
   * - :math:`P + 522`
     - last busy cycle, beam 7 enters the FIFO
   * - :math:`P + 526`
     - meter latch of a window's last pass
   * - :math:`P + 528`
     - next take at the earliest

The next write starts no earlier than :math:`P + 512`, because the line is
written only while no pass runs, and its take follows 16 cycles later. A swap
takes the place of a take in the cycle it happens, so a pass that would start
then starts one cycle later. The engine's pipeline is 11 cycles from the last
issue of a beam (:math:`P + 64b + 63`) to its sample.

Cycle budget
------------

.. list-table::
   :header-rows: 1

   * - Work
     - Cycles
     - Budget
   * - write a frame into the line
     - 16
     -
   * - one pass
     - 512 issue cycles, busy to :math:`P + 522`
     -
   * - frame to last beam in the FIFO, line free
     - 539 after the frame's last beat
     - 960 per frame, 640 to the last beam
   * - tap generation, 128 pairs of 112 cycles
     - 14,336
     - 14,400, fixed
   * - commit to swap
     - at most 14,400 + 511
     - 16,384

A pair takes 112 cycles because its 16 taps share :math:`\mu` and their seven
Horner steps are interleaved on the generator's one multiplier, which issues
every cycle. The generator reports done in the fixed cycle
:math:`c + 14400` after a COMMIT in cycle :math:`c` whatever its own finishing
cycle, so the swap time depends only on passes. A swap waits at most for the
rest of one running pass.

RAMs and stores
---------------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Implementation
   * - delay line
     - 4 x 1,024 x 16 (sample :math:`s` of channel :math:`c` in bank
       :math:`s \bmod 4`, word :math:`64c + \lfloor s / 4 \rfloor \bmod 64`)
     - four 1,024 x 16 macros
   * - tap banks
     - 2 x 512 x 64 (tap :math:`4g + k` of pair :math:`(b, c)` in lane
       :math:`k` of word :math:`64b + 4c + g`)
     - two 512 x 64 macros
   * - shadow steering table
     - 128 x 32
     - flops behind the RAM wrapper (4,096 bits, at its threshold)
   * - committed integer delays and beam masks
     - 2 x (128 x 8 + 8)
     - flops
   * - frame buffers
     - 2 x 16 x 16
     - flops
   * - output FIFO
     - 32 x 21 (sample, beam index, mark, last)
     - flops

Every RAM sits behind ``enm_ram_sp`` and gives its read data two cycles after
the request. Neither the delay line nor the tap banks are cleared at reset.
The fill bounds every line read, and a tap bank is read only after a swap has
filled it.

Arithmetic
----------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Notes
   * - Farrow coefficient, Horner accumulator
     - 24, signed
     - 22 fraction bits, no intermediate overflow for any :math:`f`
   * - fraction :math:`f`
     - 8, unsigned
     - :math:`\mu = f / 256`
   * - weight
     - 16, Q1.15
     -
   * - tap
     - 16, Q1.15
     - rounded and saturated after the weight
   * - sample
     - 16, signed
     -
   * - product
     - 32, exact
     -
   * - beam sum
     - 40, exact
     - 256 products
   * - beam sample
     - 16, signed
     - sum rounded at bit 15 and saturated

Rounding budget
---------------

Two roundings separate a beam from the ideal filter-and-sum of its 16-bit
input through the Farrow polynomial: each tap is rounded to 16 bits, and each
beam sum is rounded to 16 bits. The table gives each error's power relative
to the beam's signal, as computed by ``scripts/bf_rounding.py`` over 50
steerings with random delays on the register grid. A signal at -20 dBFS has
an rms 20 dB below that of a full-scale sine and fills the band from 16 to
32 kHz. The Farrow approximation itself is not included, because the design
script reports it separately.

.. list-table::
   :header-rows: 1

   * - Case
     - Tap rounding
     - Output rounding
     - Both
   * - beam steered on its signal at -20 dBFS on every channel, positive
       weights summing to 1
     - -77.0 dB (worst -73.0 dB)
     - -78.1 dB
     - -74.5 dB (worst -71.8 dB)
   * - independent signals at -20 dBFS on every channel, weights 1/16
     - -64.8 dB (worst -63.6 dB)
     - -66.0 dB
     - -62.4 dB (worst -61.6 dB)

With a steered beam the taps' errors add incoherently while the signal adds
coherently, so the tap error sits well below the signal. With independent
signals and weights of 1/16 the beam carries only a sixteenth of the power of
one channel, and both errors come 12 dB closer. The output rounding error is
that of a uniform quantizer (1/12 of a square LSB) against the beam's power.

The delays are held on a grid of 1/256 sample, so a bearing whose exact delays
fall between grid points is steered with each delay off by up to 1/512
sample. Over the band from 16 to 32 kHz that error is -55 dB on average over
the position between grid points and -50 dB for an offset of a full 1/512
sample, and the beam's coherent gain falls by a fraction of about
:math:`3 \times 10^{-6}`, which leaves the beam pattern unchanged. The
fidelity target is therefore measured with every delay on the grid, against
the ideal beam of those delays.

Every beam delays each channel by its own :math:`m + \mu` plus a bulk delay
of 7 samples, the centre of the 16-tap interpolator. The bulk delay is common
to every channel and beam, so it shifts the beams in time and leaves the
pattern unchanged.

Invariants
----------

Two bound checkers watch the block as a whole. ``enm_bf_top_chk`` holds the
port rules (AXI4-Stream on both streams, APB4 responses and wait states, group
structure on ``m_beam``). ``enm_bf_flow_chk`` holds the rules between the
units: the engine reads only the active tap bank, a swap falls only between
passes and never in a take's cycle, the pass schedule above holds cycle for
cycle, every line read of an enabled lane returns the sample written for its
frame since ENABLE was set and within the fill captured at the take, every
take gives exactly one group or one drop, groups leave in take order with the
engine's samples, and a commit is pending from the cycle after its COMMIT
through its swap, which falls in the first cycle allowed.
