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
     - one baseband sample {Q, I} and its count, valid and ready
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
(count 0) is one past it. A sample taken in the cycle of a SAMPLE_COUNT load
still becomes the newest, but the load clears the fill and drops the held even
sample, so nothing written before the load can be read.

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
   * - sync, per completed cluster: candidate choice, 3 magnitudes, pairing
       (8 entries x 8 classes), 4 divisions, multiplies
     - about 500
     - one completion per CLUSTER_SPAN samples
   * - resamp and out, per output sample
     - at most 64
     - 64

Every multiplier is registered on its inputs and outputs, and products wider
than 16 x 16 bits are split across pipeline stages.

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
