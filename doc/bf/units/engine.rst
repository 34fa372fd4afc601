Filter-and-sum engine
=====================

The engine (``enm_bf_engine``) runs one pass for each frame taken from the
delay line. A pass reads, for every beam, channel and group of four taps, four
consecutive samples of the channel and one 64-bit tap word, multiplies them in
four lanes and accumulates the 256 products of each beam exactly. Each beam sum is rounded and saturated to 16 bits as defined in the
interface specification, section "Arithmetic", and handed to the output FIFO
and the meter in a fixed cycle. A pass takes 512 issue cycles for every beam
mask, so no timing depends on configuration.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``clk``, ``rst_n``
     - flat inputs
     - clock, synchronous reset
   * - ``ctrl``
     - ``enm_bf_ctrl_if.engine``
     - ``enable`` in, ``engine_busy`` and ``ev_clip`` out
   * - ``pass``
     - ``enm_bf_pass_if.engine``
     - ``ready`` in, ``take``, ``running`` and ``beam_mask`` out
   * - ``line_rd``
     - ``enm_bf_line_rd_if.engine``
     - sample reads, ``frame_index`` and ``fill`` in
   * - ``tap``
     - ``enm_bf_tap_if.engine``
     - tap word reads, integer delays, active bank, beam mask and swap in
   * - ``beam``
     - ``enm_bf_beam_if.source``
     - one beam sample with its index and clip flag

Pass start and capture
----------------------

A pass starts in cycle :math:`P`, the first cycle in which ``pass.ready`` and
``ctrl.enable`` are high, no pass is running and ``tap.swap`` is low.
``pass.take`` is high in that cycle only. The engine then captures the frame
index :math:`n` and the fill :math:`F` from ``line_rd``, and the active tap bank
and the beam mask from ``tap``. The first issue cycle is :math:`P` itself, so
in that cycle the engine uses the inputs directly and the capture registers
from :math:`P + 1`. ``pass.beam_mask`` follows the same rule: it shows the new
mask in :math:`P` and holds it until the next take, so a unit that samples it
with ``pass.take`` gets the mask of the pass being taken.

.. list-table:: Pass span
   :header-rows: 1

   * - Signal
     - High in
   * - ``pass.take``
     - :math:`P`
   * - ``pass.running``, ``line_rd.req``, ``tap.rd_en``
     - :math:`P` to :math:`P + 511`
   * - ``ctrl.engine_busy``
     - :math:`P` to :math:`P + 522`
   * - ``beam.valid`` for beam :math:`b`
     - :math:`P + 64b + 74`

A running pass ignores ``ctrl.enable`` and the line and steering inputs other
than the delays and tap words it reads, so a pass that sees ENABLE cleared,
the fill restarted or a new frame written finishes with what it captured. The
next pass can start in :math:`P + 512`, while the last beams of the previous
pass are still in the pipeline.

``pass.take``, ``pass.running`` and ``ctrl.engine_busy`` are combinational
from ``pass.ready``, ``ctrl.enable`` and ``tap.swap`` in the cycle of the
take. A unit that decides a swap must therefore not use ``pass.running`` of
the same cycle. The steering unit uses its own registered view of the pass.

Issue
-----

The issue counter :math:`i` runs from 0 to 511 during a pass and is zero
between passes. Cycle :math:`P + i` with :math:`i = 64b + 4c + g` serves beam
:math:`b`, channel :math:`c` and tap group :math:`g`.

.. list-table:: Issue cycle outputs
   :header-rows: 1

   * - Signal
     - Value
   * - ``tap.delay_pair``
     - :math:`16b + c`, giving the integer delay :math:`m` on
       ``tap.delay_value`` in the same cycle
   * - ``line_rd.channel``
     - :math:`c`
   * - ``line_rd.index``
     - :math:`(n - m - 4g) \bmod 256`
   * - ``line_rd.lane_en[k]``
     - :math:`m + 4g + k < F`
   * - ``tap.rd_bank``
     - the captured bank
   * - ``tap.rd_addr``
     - :math:`i`

Lane :math:`k` of the line read holds sample :math:`n - m - 4g - k`, which tap
:math:`4g + k` multiplies, and the tap word holds that tap in bits
:math:`16k + 15` to :math:`16k`. The line places each of its four banks on the
right lane (sample index mod 4), so the engine pairs lane :math:`k` with tap
word lane :math:`k` and needs no rotation of its own. A sample at or beyond the
fill is read as zero because its lane is not enabled.

The index and lane enables are formed in the issue cycle from the delay table
output, one 9-bit add and one 8-bit subtract, and the line unit forms its bank
addresses from them in the same cycle. This is the longest path into the line
RAMs. The delay cannot be read a cycle ahead, because a pass that follows a
swap in the previous cycle must already use the new bank in :math:`P`.

Tap bank
--------

The two tap banks alternate. Steering writes the inactive bank and swaps only
in a cycle in which no pass is running, and a pass that would start in that
cycle starts in the next one. The engine reads the bank it captured at the
take, which therefore equals ``tap.active_bank`` throughout the pass, and
every pass uses one steering set for all of its beams.

Pipeline
--------

Cycles are counted from the issue cycle :math:`t` of a read. Each step
registers its result at the end of the cycle given.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Cycle
     - Step
   * - :math:`t`
     - issue: delay, line request and tap read
   * - :math:`t + 2`
     - tap word arrives and is registered
   * - :math:`t + 3`
     - line lanes arrive, multiplier operand registers load both
   * - :math:`t + 4`
     - 16 partial products of 8 x 8 bits, four in each lane
   * - :math:`t + 5`
     - high and low partial products added in pairs of lanes, middle ones
       within each lane, 17 bits
   * - :math:`t + 6`
     - high, middle and low sums of the group, 18, 19 and 18 bits
   * - :math:`t + 7`
     - group split into a low part of 20 bits with a 2-bit carry and a top
       part of 15 bits
   * - :math:`t + 8`
     - low half of the accumulator with its carry, top part plus its carry
   * - :math:`t + 9`
     - high half of the accumulator
   * - :math:`t + 10`
     - saturation and clip flag into the output register
   * - :math:`t + 11`
     - ``beam.valid`` and ``ctrl.ev_clip``

The last read of beam :math:`b` is issued in :math:`P + 64b + 63`, so its
sample is valid in :math:`P + 64b + 74`. Valid, first-group and last-group
flags, the beam index and the beam's mask bit travel with each read, and every
data register loads only when its stage holds a read.

Multipliers
-----------

Each lane splits its sample :math:`s` and tap :math:`w` into a signed high
byte and an unsigned low byte, :math:`s = 2^8 s_h + s_l` and
:math:`w = 2^8 w_h + w_l`. The lane forms the four 8 x 8 products
:math:`s_h w_h`, :math:`s_h w_l`, :math:`s_l w_h` and :math:`s_l w_l`, each
16 bits wide, and registers them. The product is never formed whole. The
following two stages add the partial products of the same weight over the four
lanes: the high sum (:math:`2^{16}`), the middle sum (:math:`2^8`) and the low
sum (unsigned). Synthesis builds the final add of a multiplier as a ripple
adder, and a 16 x 16 or 16 x 8 product with its 32-bit or 24-bit final add does
not meet the clock in the slow corner. Every carry-propagate add of the
datapath is therefore at most 22 bits wide.

Accumulator
-----------

The 40-bit accumulator is split into a low and a high half of 20 bits, and
the group sum is split at the same bit. The low part of the group adds the low
sum, the middle sum's bits 11 to 0 shifted by 8 and the high sum's bits 3 to 0
shifted by 16, which gives 20 bits and a carry of at most 2. The top part adds
the sign-extended remaining bits of the middle and high sums and, one cycle
later, that carry.

The low half of the accumulator adds the low part of the group and registers
its carry. The high half adds the top part and that carry one cycle later. The
first group of a beam loads each half instead of adding to it, the low half
with the rounding bias :math:`2^{14}` and the high half with zero. Because the
next beam's first group enters the low half while the high half finishes the
previous beam, the low half of a beam's last group is held in a separate
register for the saturation stage.

The sum of 256 products is exact: a product is at most :math:`2^{30}` in
magnitude and the beam sum at most :math:`2^{38}`, so the bias never
overflows the accumulator.

Output
------

The accumulator holds :math:`s + 2^{14}`, so the rounded value
:math:`r = (s + 2^{14}) \gg 15` is its bits 39 to 15 and needs no add. It fits
16 bits when the accumulator's bits 39 to 30 are all equal. Otherwise the
sample saturates to 32,767 or -32,768 by the sign of :math:`r`, and
``beam.clip`` is high. ``beam.valid``, ``beam.beam``, ``beam.sample`` and
``beam.clip`` come from the output register for every beam, enabled or not.
``ctrl.ev_clip`` is high with ``beam.valid`` when the sample clipped and its
beam is enabled in the mask captured by its pass.

Reset
-----

Reset clears the issue counter, the running flag, the capture registers, the
flags that travel with each read, ``beam.valid`` and ``ctrl.ev_clip``. The
datapath registers are not reset, because they load only with a valid read.

Assertions
----------

The bound checker ``enm_bf_engine_chk`` follows the latest pass and the one
before it, and checks the following:

* ``pass.take`` is high exactly in the cycles with ``pass.ready``, ENABLE, no
  swap and no pass running.
* ``pass.running``, ``line_rd.req`` and ``tap.rd_en`` are high for exactly 512
  cycles from the take, and ``ctrl.engine_busy`` for 523.
* ``pass.beam_mask`` equals ``tap.beam_mask`` at the take and holds until the
  next take.
* Every read has the tap address, delay pair, channel and line index of its
  issue cycle, reads the captured bank, which equals ``tap.active_bank``, and
  has the lane enables given by the captured fill.
* ``beam.valid`` is high exactly in :math:`P + 64b + 74` for beams 0 to 7 of
  each pass, with the beam index :math:`b`.
* ``ctrl.ev_clip`` is high exactly with a valid, clipped sample of a beam
  enabled in its pass's mask.

Testbench
---------

The unit testbench (``tb_engine``) places the engine between a model of the
delay line (256 samples per channel by sample index, three cycles of read
latency, disabled lanes zero and random data between reads) and a model of
the steering set (two tap banks with their delays and masks, two cycles of read
latency). It plays vector files that ``engine_vectors.py`` generates with the
bit-exact model, and checks every beam sample, clip flag and ``ev_clip``, and
the take, running and busy cycles, against its own schedule.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``engine_basic``
     - Farrow taps with random weights, quiet samples, full line
   * - ``engine_fill``
     - restarts with fills of 1 to 23 and delays near the fill
   * - ``engine_clip``
     - full-scale samples and taps at both ends of the accumulator
   * - ``engine_edges``
     - beam sums on the rounding and saturation edges
   * - ``engine_back_to_back``
     - passes back to back, frames and restarts during a pass
   * - ``engine_swap``
     - swaps between passes and in the cycle a frame becomes ready
   * - ``engine_enable``
     - ENABLE dropped inside a pass and low when a frame becomes ready
   * - ``engine_random_N``
     - a random mix of the above
