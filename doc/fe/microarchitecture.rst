Doppler front end microarchitecture
===================================

The front end is seven units under ``enm_fe_top``. Samples flow from the ddc
through the ring to the correlator and the sync unit, and sync records flow
from the sync unit through the resampler to the output unit. Every stage can
stall the one before it, and the only place where data is dropped is the
ddc's input FIFO, so a slow correlator shows up as OVERRUN and never as a lost
sample inside the chain.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Contents
   * - ddc
     - ``enm_fe_ddc``
     - input FIFO, NCO, CORDIC mixer, 48-tap decimating filter, sample count
   * - ring
     - ``enm_fe_ring``
     - 4,096 x 64 sample RAM (four 1,024 x 64 macros), slot arbiter, fill
       count, newest count
   * - corr
     - ``enm_fe_corr``
     - replica RAM (1,024 x 16), replica energy, correlation and window
       energy, threshold test
   * - sync
     - ``enm_fe_sync``
     - cluster tracking, history of 8, pairing, magnitudes, refinement,
       divider, record queue of 2
   * - resamp
     - ``enm_fe_resamp``
     - ring rule, position accumulator, Farrow interpolator
   * - out
     - ``enm_fe_out``
     - header beats, rotator, cut beat, m_bb register slice
   * - control
     - ``enm_fe_control``
     - APB4 registers, format table, counters, interrupt

The shared modules are ``enm_fe_cordic`` (serial, 17 cycles), ``enm_fe_divider``
(serial, 61 cycles) and the HARQ block's RAM wrapper ``enm_ram_sp``.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Interface
     - From, to
     - Contents
   * - ``enm_fe_bb_if``
     - ddc, ring
     - one baseband sample {Q, I}, its count and stale flag, valid and ready
   * - ``enm_fe_ring_stat_if``
     - ring, readers
     - write pulse, newest count, fill
   * - ``enm_fe_ring_rd_if``
     - corr and resamp, ring
     - word read request, slot grant, read data 3 cycles after the grant
   * - ``enm_fe_metric_if``
     - corr, sync
     - count, correlation, metric, window energy, threshold flag
   * - ``enm_fe_rec_if``
     - sync, resamp
     - head of the record queue
   * - ``enm_fe_samp_if``
     - resamp, out
     - record start, interpolated samples, last or cut
   * - ``enm_fe_ctrl_if``
     - control, all
     - configuration, replica load, sample count load, status, event pulses

Sample ring
-----------

Sample :math:`t` is stored in word :math:`t \bmod 8192` shifted right by one,
in bits 31:0 for an even count and 63:32 for an odd one. The port of the RAM
is shared in a fixed frame of four cycles: slots 0 and 2 belong to the
correlator, slot 1 to the writer and slot 3 to the resampler. A slot that its
owner does not use stays idle. A sample is readable from the cycle its write
pulse is seen on ``enm_fe_ring_stat_if``. The ring keeps the even sample of a
word in a register until its odd partner arrives and writes whole words, and
it forwards the held sample to a reader of that word.

A sample taken from the ddc in cycle :math:`a` pulses ``written`` and updates
``newest`` and ``fill`` in cycle :math:`a + 1`, and every read granted from
then on returns it. After reset ``newest`` holds all ones, so the first sample
(count 0) is one past it. A SAMPLE_COUNT load clears the fill and drops the
held even sample. The ddc marks a sample stale on ``enm_fe_bb_if`` when it
completed in or before the cycle of the load, so it carries a count of the old
numbering; a stale sample is written and becomes the newest, but the fill does
not count it. Stale samples are taken only while the fill is 0, since the ddc
offers its samples in order, so nothing of the old numbering can be read.

The age of sample :math:`t` is :math:`\mathit{newest} - t`, modulo
:math:`2^{32}` and read as signed. A reader may use sample :math:`t` only when
:math:`0 \leq \mathit{age} < \min(\mathit{fill}, 8160)`. The margin of 32
samples covers the reads in flight between a reader's check and its data.
The resampler applies the rule to each sample as it enters the interpolation
window. A sample that was read in time but is held while m_bb is stalled
therefore still cuts the burst once its age reaches the limit, and samples
already in the window are not checked again.

Cycle budget
------------

.. list-table::
   :header-rows: 1

   * - Work
     - Cycles, worst case
     - Budget
   * - ddc, per input sample: one CORDIC rotation
     - 17 plus FIFO and filter
     - 960 per input sample
   * - ddc filter, per baseband sample: 48 taps on two rails
     - about 100
     - 3,840
   * - corr, per processed sample: R multiply-accumulates, one a cycle, in the
       correlator's ring slots (two samples per word, a word every two cycles)
     - R + about 40
     - 3,840
   * - sync, per processed sample: cluster tracking and ageing
     - under 10
     - 3,840
   * - sync, per completed cluster: candidate choice, 2 half-sample values,
       5 magnitudes, pairing (8 entries x 8 classes), 3 divisions, multiplies
     - at most 595
     - one completion per CLUSTER_SPAN samples
   * - resamp and out, per output sample
     - at most 64
     - 64

Every multiplier is registered on its inputs and outputs, and products wider
than 16 x 16 bits are split across pipeline stages.

Peak refinement
---------------

The sync unit places each reference arrival between samples from the
correlation at :math:`t - 1`, :math:`t` and :math:`t + 1`, which the
candidate store already holds. The three values are shifted left together
towards full scale, interpolated to half a sample either side by a three-tap
filter, and the five magnitudes of this half-sample grid come from the
CORDIC. A parabola through the largest of the three inner magnitudes and its
two neighbours gives the vertex, and a table indexed by the vertex removes
the bias that the grid leaves on an ideal peak (Doppler front end arithmetic,
section "Refinement"). The interpolator is the least-squares half-sample
delay over the flat 16 kHz band at 24 kHz with its taps held to a sum of one,
and the table inverts the grid's response to an ideal peak of that band. Both
come from the design script, whose report (``make fe-tables-report``) gives a
worst bias on that peak of 0.0465 samples for the parabola on three
magnitudes, 0.0182 for the grid and 0.0010 with the table.

The unity gain at DC is there for flat peaks. Release 1.0 used the
unconstrained least-squares taps, whose gain at DC is 1.013. On a flat peak
(the arrival and both neighbours equal after the normalizing shift, as a
saturated correlator gives) both half-sample values then exceed the centre,
and the tie rule takes the early one, so the peak was placed half a sample
early. With unity gain all five magnitudes are equal and the fraction is 0.
The constraint raises the grid's own bias from 0.0123 to 0.0182 samples,
which the table removes.

The refinement was chosen, with the interpolator of release 1.0, on the timing
split of ``make fe-targets``, which refines the 2,000 bursts of the timing run
at -9 dB and their noise-free twins with each option in the floating-point
model. The noise column is the rms
difference between a burst and its twin at the first data sample, which is
where most misses occur.

.. list-table:: Refinement options, floating-point model, 2,000 bursts at -9 dB
   :header-rows: 1

   * - Option
     - Hardware beyond the three-point parabola
     - Within 0.25
     - Noise-free worst
     - Noise, first sample
   * - parabola on three magnitudes
     - none
     - 98.40%
     - 0.075
     - 0.0938
   * - the same, bias removed by the exact inverse of its response
     - a table indexed by the fraction
     - 99.05%
     - 0.020
     - 0.0930
   * - least-squares parabola over five magnitudes
     - two stored correlation values, two magnitudes, a five-point fit
     - 60.10%
     - 0.396
     - 0.2071
   * - half-sample grid, uncorrected
     - two magnitudes, ten products
     - 99.10%
     - 0.037
     - 0.0906
   * - half-sample grid with its table (chosen)
     - two magnitudes, ten products, a table of 97 entries
     - 99.25%
     - 0.021
     - 0.0907
   * - maximum of :math:`|c|` by correlation at fractional lags
     - correlations of the replica length at fractional lags
     - 99.35%
     - 0.020
     - 0.0895

With the unity-gain interpolator of this release, the same split gives 99.05%
for the uncorrected grid (noise-free worst 0.046, noise 0.0905) and 99.20%
with its table (0.021, 0.0906).

The parabola on magnitudes is biased by up to 0.075 samples on these bursts,
and its table removes the bias but not its noise, which the complex values
carry better. The five-point fit fails because the samples two away from the
peak lie outside the main lobe. The half-sample grid comes within 1.5% of the
noise of the exact maximum of :math:`|c|` at the cost of two magnitudes and
ten products per cluster, against two more correlations of 1,024 taps for a
fine correlation. Its table is a lookup and an add.

None of the options reaches 99.3% with margin, because the miss that is left
is noise at the level of the exact maximum. Every noise-free twin lies within
0.021 samples of the truth, and the noise alone, the difference between a
burst and its twin, leaves 15 bursts outside 0.25, as many as the full
error. The noise on one peak time is 0.072 samples rms, and the start
rule weighs the first peak by :math:`1 + (K - L)/D = 1.23` and the second by
:math:`-0.23`, so the first data sample carries 0.091 samples rms, and 0.25
lies 2.75 times that from the truth. The noise-free worst of 0.021 at
:math:`a = -4 \cdot 10^{-3}` belongs to the start rule as well, because the
exact peak times leave 0.020 there (about :math:`K a^2`).

The normalizing shift keeps the CORDIC's truncation, a few LSBs on magnitudes
of about 1,600 at -9 dB, from biasing the vertex of a weak peak. Without it
the timing run of ``make fe-targets`` placed 1,983 bursts of the bit-exact
model within 0.25 samples, and with it 1,985, as many as the floating-point
model (both with the interpolator of release 1.0).

Flow control
------------

The ring accepts a baseband sample from the ddc only while the correlator
raises ``corr_ready`` on ``enm_fe_ring_stat_if``. The correlator lowers it
from the write of a sample it must process until it has started on that
sample's window and can take the next one, and keeps it high while detection
is off. The correlator in turn waits for the sync unit's ready on
``enm_fe_metric_if``. A stall anywhere in this chain therefore backs up into
the ddc, which stops taking samples from its input FIFO, and only the FIFO can
drop a sample (OVERRUN).
