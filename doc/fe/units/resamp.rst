Resampler
=========

The resampler (``enm_fe_resamp``) takes the sync record at the head of the
record queue, reads the burst's baseband samples from the ring and computes
the :math:`N` output samples at the positions
:math:`P_j = \mathit{start} \cdot 2^{14} + j \cdot \mathit{step}` with the
Farrow interpolator of the fixed-point specification (section "Resampling").
It hands the output unit a start beat that carries the record, then the
samples in order, and ends the burst either with the last sample or with a
cut beat. It works on one record at a time and runs ahead of real time
whenever the samples it needs are already in the ring.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``rec``
     - ``enm_fe_rec_if.sink``
     - head of the sync unit's record queue
   * - ``rd``
     - ``enm_fe_ring_rd_if.reader``
     - word reads in ring slot 3
   * - ``stat``
     - ``enm_fe_ring_stat_if.reader``
     - newest count and fill for the ring rule
   * - ``samp``
     - ``enm_fe_samp_if.source``
     - start beat, samples and cut beat to the output unit
   * - ``ctrl``
     - ``enm_fe_ctrl_if.resamp``
     - ``enable`` in, ``burst_busy`` and ``ev_cut_burst`` out

The unit is built from four modules: ``enm_fe_resamp`` (burst control,
position, window and beat register), ``enm_fe_resamp_fetch`` (ring reads and
sample buffer), ``enm_fe_resamp_farrow`` (tap sums and Horner evaluation) and
``enm_fe_resamp_age`` (the ring rule for one sample count).

Burst sequence
--------------

A record is taken from the queue when the resampler is idle and ENABLE is
set, so the record leaves the queue as its burst begins and the queue holds
only records that have not started. In the next cycle the oldest sample of
output 0, :math:`b_0 = i_0 - T/2 + 1`, is checked against the ring rule. If
it has been overwritten (its age is at least :math:`\min(\mathit{fill},
8160)`), or ENABLE has been cleared, the record is dropped without any beat
and ``ev_cut_burst`` pulses. Otherwise the start beat is loaded into the beat
register and the burst runs. A first sample that is not yet written does not
drop the record: the start beat goes out and the resampler waits for the
sample.

.. list-table:: States
   :header-rows: 1

   * - State
     - Work
     - Next
   * - idle
     - ``rec.ready`` high while ENABLE is set
     - check, when a record is taken
   * - check
     - ring rule of :math:`b_0`, start beat
     - idle (dropped) or run
   * - run
     - reads, window, interpolation, sample beats
     - drain after the last sample is accepted, cut on an overwritten sample
       or ENABLE clear
   * - cut
     - pipeline flushed, the beat in the beat register is delivered, then the
       cut beat is loaded
     - drain
   * - drain
     - waits for the beat register to empty and for a read in flight
     - idle

Position and window
-------------------

The position is kept as a 30-bit fraction and the count of the next sample to
enter the window. When output :math:`j` starts, :math:`\mu` is taken from
bits 29:14 of the fraction, and ``step`` is added to the fraction. The integer
part of the step and the carry of that sum give the number of samples (0 to 4)
that must enter the window before output :math:`j + 1` can start. A new
record sets this number to :math:`T`, so the window is filled from
:math:`b_0`. The sum of fraction and step is formed in halves in the two
cycles after the fraction changes. It has always settled when it is used,
because an output starts at least :math:`T` cycles after a record is taken
and :math:`(Q + 1) T / L` cycles after the previous output.

The window holds :math:`T` samples of 32 bits in flops, with
:math:`x_0` oldest. A sample enters at the top and the others move down one
place, at most one sample a cycle, and only while the interpolator is not
reading the window.

Ring reads
----------

``enm_fe_resamp_fetch`` keeps the next count to read and a buffer of four
samples ahead of the window. It requests the word of that count when the
sample is readable under the ring rule and the buffer has room for two
samples, and it keeps at most one read in flight. Because the data returns 3
cycles after the grant and the next resampler slot is 4 cycles after it, one
read in flight does not lose a slot. From an even count the word gives both
samples if the odd one is also written, and only the even one otherwise. From
an odd count it gives the odd sample. The count one and two ahead is kept in
registers (the low half plus one and plus two, the high half plus one),
formed in the cycle after each change, so a grant only selects among them.

With the data already in the ring, a step near 1 needs one new sample per
output, which is half a word read per output sample, and a burst start needs
:math:`T/2` reads (one more when :math:`b_0` is odd). While the resampler
waits on the writer, every new sample is read on its own, one read per
output sample. The buffer is refilled at up to two samples per 4 cycles,
far above the rate at which the window takes samples.

Ring rule
---------

Every sample is checked as it enters the window, with the newest count and
the fill of that cycle. A sample that is not yet written is waited for, and a
sample that is overwritten cuts the burst. A sample read from the ring in
time but held in the buffer while the output is stalled is therefore still
refused once it has aged past the limit. Samples already in the window are
not checked again, because they are no longer read from the ring. A read is
requested only for a readable sample, so the 32-sample margin of the ring
rule covers the read in flight.

Interpolator
------------

``enm_fe_resamp_farrow`` computes the tap sums :math:`w_Q` down to
:math:`w_0` for I and Q in parallel and evaluates the Horner form as the sums
arrive. The number of tap lanes :math:`L` is 1 when :math:`(Q + 1) T \le 52`
and 2 otherwise. With the tables of the design script (:math:`T = 10`,
:math:`Q = 4`) the unit has one lane. Every multiplier of the unit is 8 x 8:
a tap product is formed from four quarters per rail, a Horner product from
eight.

.. list-table:: Tap-sum pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - issue
     - one :math:`(m, k)` a cycle per lane, :math:`m` from :math:`Q` down to 0
   * - operands
     - coefficient :math:`C_{m,k}` and window sample :math:`x_k` registered
   * - quarters
     - both split into a signed high and an unsigned low byte, four 8 x 8
       quarters per rail and lane, registered
   * - product
     - the outer quarters side by side plus the inner two, 32 bits, registered
   * - accumulate
     - 37-bit sum per rail and lane, a 19-bit low and an 18-bit high part with
       the carry between them registered, lane 0 starting from :math:`2^9`
   * - sum
     - after the last tap of :math:`m`, the high part takes the last carry,
       the lanes are added and the sum shifted right by 10 gives :math:`w_m`
       (27 bits)

:math:`y` (31 bits) is split at bit 16 into an unsigned low part and a signed
high part, and each is multiplied by :math:`\mu` from the four 8 x 8 quarters
of its two bytes and the two bytes of :math:`\mu`. Then
:math:`(y \mu + 2^{15}) \ggg 16` is the high product plus bits 31:16 of the
low product plus its bit 15.

.. list-table:: Horner step, 7 cycles
   :header-rows: 1

   * - Cycle
     - Work
   * - sum
     - low 16 bits of :math:`y = w_m` plus the carry term, with their carry out
   * - high
     - high 15 bits of :math:`y` with that carry
   * - multiply
     - the eight quarters per rail, registered
   * - part
     - the quarters joined into the low and the high product
   * - round
     - bits 15:0 of the high product plus bits 31:16 and bit 15 of the low
       product, 18 bits
   * - add
     - the upper bits of the high product take the top two bits of that sum,
       which gives the carry term for the next :math:`y`
   * - wait
     - until :math:`w_{m-1}` is ready

The first step takes :math:`y = w_Q` with a zero carry term. The last step
adds the output rounding :math:`2^3` in its round cycle, so the final
:math:`y` already holds :math:`y + 8` of the specification. It is shifted
right by 4 in one cycle and saturated to 16 bits in the next, and the result
is written to a two-entry output queue. A tap sum takes :math:`T / L`
cycles and a Horner step 7, and the module refuses a shape with
:math:`T / L < 7`, so every :math:`w_m` is taken in the cycle it is ready and
the Horner evaluation of one output overlaps the tap sums of the next.

An output starts when the window holds its samples, the previous output has
finished issuing and fewer than two results are in the interpolator or the
output queue. Backpressure from the output unit therefore stops new outputs
and never overflows the queue.

Cycles per output sample
------------------------

An output issues :math:`(Q + 1) T / L` cycles of taps (50 with the current
tables), and the window then takes the new samples at one a cycle before the
next output starts. With the data in the ring and the output ready, the
resampler produces one sample every :math:`(Q + 1) T / L + s` cycles, where
:math:`s` is the number of samples that enter the window (one for most
outputs when the step is near 1). This is 51 cycles for most outputs and 52
when two samples enter, against the budget of 64. The top-level test
``target_cycles`` (``make test-fe``) measures the figure on the whole block,
and at this revision saw at most 52 cycles between output samples.

Cut and end of burst
--------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - last sample accepted by the output unit
     - burst complete, no cut beat
   * - the next sample of the window is overwritten
     - cut
   * - ENABLE cleared while running
     - cut
   * - ENABLE cleared, or :math:`b_0` overwritten, before the start beat
     - record dropped, ``ev_cut_burst``, no beat

On a cut, the interpolator and the output queue are flushed and no new read
is requested. A beat already in the beat register is delivered first. If it
is the last sample the burst is complete and no cut beat follows. Otherwise
the cut beat is loaded with ``delivered``, the number of samples accepted by
the output unit, and ``ev_cut_burst`` pulses in the next cycle. The record is
then finished, and the unit returns to idle once the cut beat has been taken
and no read is in flight. ``burst_busy`` (STATUS bit 7) is high from the
cycle after a record is taken until the unit is idle again.

A long stall of ``m_bb`` fills the unit: the beat register holds one sample,
the output queue two, and the window holds the samples of the next output,
which cannot start while two results wait. Samples in the window are not
checked again, so the stall itself cuts nothing. After the stall that output
starts once the queue has room, and the window asks for its next sample when
the output's taps have issued, 50 cycles later. A cut found then flushes that
output, while the queue has normally passed its second result to the beat
register by that time. If the next output needs no new sample, it starts at
once instead and the earlier one reaches the beat register before the cut.
The interface specification (section "Cut bursts") gives the resulting
counts.

Reset
-----

Reset returns the unit to idle with an empty beat register, no read in
flight and an empty interpolator. ``rec.ready`` is low in every reset cycle.
The window, the sample buffer and the record register are not cleared, and a
new record loads everything that is read.

Assertions
----------

The bound checker ``enm_fe_resamp_chk`` keeps its own position and window
count for each record and checks the following:

* Every sample entering the window is readable under the ring rule in that
  cycle, and is the sample the position calls for.
* Every read is granted only for a readable sample (and its odd partner only
  when written), and returns 3 cycles after the grant.
* At every output start the window holds :math:`x_0 \ldots x_{T-1}` of
  :math:`P_j`, and :math:`\mu` equals bits 29:14 of :math:`P_j`.
* A tap sum is never overwritten before the Horner step takes it.
* ``samp`` beats hold with stable contents until accepted, the start beat
  comes first and once, a full burst has exactly :math:`N` samples with the
  last flag on sample :math:`N - 1`, and a cut beat carries the number of
  samples delivered.
* Every record ends exactly once: delivered in full with no cut event, or
  cut or dropped with exactly one ``ev_cut_burst`` pulse.
* A record is taken only while ENABLE is set.
