Doppler front end models
========================

Expected values for every test of the front end come from a bit-exact model
written from the specification. Statistics over thousands of bursts come from
the same model, driven by behavioural models of a transmitting node, the
channel and the converter, and compared with a floating-point model of the
same algorithm. The models are NumPy code in ``dv/fe/model`` and take the
filter, Farrow and CORDIC tables from the design script, so they share no
number with the RTL other than those tables.

Bit-exact model
---------------

``fe_model.py`` follows the arithmetic section of the specification stage by
stage, and each stage can be driven alone.

.. list-table::
   :header-rows: 1

   * - Stage
     - Entry points
     - Input and output
   * - CORDIC and divider
     - ``cordic_rotate``, ``cordic_vector``, ``divide``
     - integer vectors and angles, or numerator and divisor
   * - ddc
     - ``Ddc.process``, ``Ddc.load_count``
     - converter samples and CARRIER to baseband I, Q and counts
   * - corr
     - ``corr_stage``, ``replica_energy``, ``above_threshold``
     - baseband window and replica to :math:`C^I`, :math:`C^Q`, M,
       :math:`E_w` and the threshold flag of every processed sample
   * - sync
     - ``Sync.feed``, ``Sync.feed_block``, ``Sync.start``, ``Sync.stop``
     - processed samples to events: record, busy drop, unpaired cluster,
       discarded cluster
   * - resamp and out
     - ``out_stage``, ``resample``, ``rotate``, ``header_beats``
     - record and a sample lookup to m_bb beats (TDATA, TUSER, TLAST), in
       full or cut after a given number of samples
   * - whole block
     - ``FeModel``, ``run_model``, ``setup_writes``
     - converter beats, register writes, FIFO drops and m_bb stalls to
       bursts, counters and interrupt causes
   * - converter stream cycles
     - ``sample_cycles``, ``keeps_old_count``, ``fill_at``
     - the cycle in which the ddc takes a sample's last beat to its
       completion and acceptance cycles, the numbering it keeps under a
       SAMPLE_COUNT load, and FILL for a read in a given cycle

The correlator sums are computed in double precision, which is exact because
every partial sum is an integer below :math:`2^{53}`. ``Sync.feed_block``
skips stretches with no open cluster and no sample above the threshold, and
the unit tests show it equal to feeding one sample at a time. The sync stage
reads its registers from a settings object that the caller may change
between samples, and takes a copy at each completion as the block does. A
class takes part in pairing and in the ageing span only while both its D and
its N are non-zero (``class_in_use``). The queue occupancy at a pairing is
supplied by the caller.

``FeModel`` is a transaction-level model of the whole block. Time is counted
in converter beats. A register write listed at beat m is applied after every
effect of the beats before it and before beat m enters the block, and a write
of the pseudo-register ``RESET`` resets the block there. A test must place
each write far enough from the processing of a baseband sample for this order
to hold in the RTL too, except a SAMPLE_COUNT load (below). Beats that the
RTL drops in its input FIFO are given to the model by index, because the drop
depends on cycle timing. The output
side assumes the resampler is never slower than the ring, so a burst advances
as soon as the samples it needs are written. m_bb is ready except in stall
windows given by beat index, and in a stall a burst is cut when the oldest
sample of its next output leaves the readable part of the ring. A record
leaves the queue when its burst starts, so two records can wait behind the
burst in progress. Bursts cut by a clear of ENABLE or by a stall depend on
cycle timing, so a checker compares them as a prefix of the model's full
burst followed by the cut beat.

A SAMPLE_COUNT load listed at beat m leaves every sample made by the earlier
beats in the old numbering. Such a sample stays in the model's store, but FILL
counts only the samples from beat m on, and the ring rule admits only those,
so nothing of the old numbering is readable. The beat at which a load is
listed follows from its cycle. The ddc completes the sample whose last beat it
takes in cycle p in cycle p + 72, and a load acting in that cycle or later
leaves the sample in the old numbering (``keeps_old_count``), so the load is
listed after that beat. A load acting earlier is listed before it.
``fill_at`` applies the same rule cycle by cycle and counts a sample from the
cycle after the ring accepts it, which is p + 73 for an even count and up to
3 cycles later for an odd count waiting for the ring's write slot.

Signal models
-------------

``fe_signal.py`` builds converter samples and the truth of every burst.

* Transmitter. A burst is a chirp, shaped QPSK data and a second chirp,
  written as a function of continuous transmit time. The chirp is a
  hyperbolic FM sweep from 16 to 32 kHz (-8 to +8 kHz at baseband) with a
  5% cosine taper, 1,024 samples at 24 kHz by default and shorter for RTL
  tests. Its replica is the chirp sampled at 24 kHz and rounded to 8-bit I
  and Q at a peak of 127. Its range-Doppler constant is
  :math:`K = R f_0 / (f_1 - f_0)`, 1,024 for the default sweep. The data
  are QPSK symbols at 12 kBd with a root raised cosine pulse of roll-off 0.25
  truncated to 8 symbols each side, and data sample 0 lies L samples after
  the last replica sample of the first chirp. The layout with both chirps
  ahead of the data uses :math:`L = D + 64`.
* Channel. The received passband is the sum over paths of the transmitted
  passband evaluated at :math:`(1 + a)(t - t_0 - \tau_p)`, with the delay
  :math:`\tau_p` given in baseband samples, and scaled by the gain
  :math:`g_p`, so the time scaling is exact. White Gaussian noise is added at
  a given in-band SNR, the mean burst power over the noise power in the 16 to
  32 kHz band (one third of the white noise power at 96 kHz). Impulsive
  clicks arrive as a Poisson process, 100 per second in the targets. Each is
  a decaying oscillation of 16 samples whose peak power is 20 dB above the
  noise power, and their positions are returned with the samples.
* Converter. Signal and noise are scaled to a total of 2,048 LSB rms and
  rounded to 16 bits.
* Truth. An instant at input sample x has the baseband count
  :math:`(x + 20.5)/4`, because baseband sample n is made at input sample
  :math:`4n + 3` by a symmetric filter of 48 taps. The truth of a burst is
  the count of every data sample on the direct path, the first chirp's peak
  and the transmitted data samples.

Floating-point model
--------------------

``fe_float.py`` runs the same algorithm in double precision: mixing with an
exact phase, the design's filter taps, correlation with the unquantized
replica, the metric :math:`|c|^2 / (E_r E_w)` against THRESHOLD /
:math:`2^{16}`, the same cluster and pairing rules, the refinement on the
half-sample grid with the design's interpolator and correction table but
without the normalizing shift, the CORDIC or rounding (the vertex clamped to a
quarter sample), and the record arithmetic, Farrow interpolation and rotation
without rounding. It consumes every record at once.

Target measurement
------------------

``scripts/fe_targets.py`` (``make fe-targets``) measures each target of the
model on the default format: a replica of 1,024 samples, D = 4,096, L = 64,
N = 2,944, carrier 24 kHz. The default format is the reset state of the block,
so the script writes only the replica, REPLICA_LEN, REPLICA_K and CTRL, and
prints these writes and the other registers read back. ``--set NAME=VALUE``
adds a register write for a comparison. The reset values are the operating
point below.

.. list-table::
   :header-rows: 1

   * - Register
     - Reset value
     - Reason
   * - THRESHOLD
     - 1,100 (0.0168)
     - about 16 times the mean metric of noise alone (1/930), so noise
       crosses it rarely while a chirp at -12 dB passes it
   * - REF_RATIO
     - 26,090 (4 dB)
     - above the sampled sidelobes of the replica (-11 dB at a half-sample
       offset) with room for noise at -9 dB
   * - DOPPLER_TOL
     - 4,211
     - :math:`a_{max} = 4 \times 10^{-3}`
   * - REPLICA_K
     - 1,024, also written
     - range-Doppler constant of the sweep
   * - CLUSTER_SPAN, CARRIER, format class 0
     - 480, 24 kHz, the default format
     - 20 ms, the carrier and the burst of the targets

Each burst is played from reset in a stream of its own, with
:math:`a` drawn uniformly in :math:`\pm 4 \times 10^{-3}`. A burst is synced
when the model outputs a record of its class whose data positions
:math:`\mathit{start} + j \cdot \mathit{step}` all lie within 8 samples of the
truth, which tells its chirps from any other cluster. Every other record counts as a false sync.

.. list-table::
   :header-rows: 1

   * - Target
     - Measurement
   * - sync rate
     - 2,000 bursts at -12 dB in-band SNR over AWGN, bit-exact model
   * - fixed against float
     - 1,000 bursts at each SNR from -16 to -10 dB in 1 dB steps, both models
       on the same samples. The 99% point of each model is interpolated
       linearly in the logarithm of the miss rate between the two grid points
       around it, and a point without a miss counts as half a miss.
   * - false sync
     - 60 s of noise alone and 60 s of noise with clicks, bit-exact model,
       detection enabled throughout
   * - timing
     - 2,000 bursts at -9 dB. The worst data sample of each synced burst is
       compared with the truth.
   * - timing split
     - Bias and noise of the timing, both models. First 144 noise-free
       bursts, 9 values of :math:`a` from :math:`-4 \times 10^{-3}` to
       :math:`+4 \times 10^{-3}` by 16 fractional positions of the peak,
       where each refined time is also compared with the band-limited maximum
       of :math:`|c|` (a correlation at fractional lags). Then the 2,000
       timing bursts, each against a noise-free twin with the same seed and
       :math:`a`: the twin's error is the bias and the difference is the
       noise. The same bursts are also refined by the other options of the
       design in the floating-point model (Doppler front end
       microarchitecture, section "Peak refinement"). ``--only timing-split``
       runs it alone.
   * - chain fidelity
     - 20 noise-free bursts. The bit-exact ddc, resampler and rotator are
       given the true step and start, rot follows from the step as in the
       block, and the output is compared with the transmitted data samples
       after one complex gain fitted by least squares.

``--quick`` takes 200 bursts for the sync and timing runs, 150 bursts a grid
point and 10 s of noise, as a smoke test. The script prints PASS or FAIL with
the figure for each target, and exits with an error when a target is missed
or a run fails.

Results
~~~~~~~

``make fe-targets`` (run as ``scripts/fe_targets.py --jobs 3``, fixed seeds,
1,176 s on the shared machine) gave the figures below at the reset values of
the registers, on the models of this revision with the unity-gain
interpolator. All six targets were met. Of the six, only the timing target
uses the fraction of an arrival time, and it moved from 1,985 to 1,984 of
2,000 bursts with the new interpolator and its table.

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Limit
     - Result
   * - sync rate at -12 dB
     - 1,998 of 2,000 bursts (99.90%), no other record
     - at least 99%
     - met
   * - fixed against float
     - 99% point at -12.64 dB for both models, a loss of 0.00 dB
     - at most 0.5 dB
     - met
   * - false sync, noise alone
     - no record and no cluster in 60 s
     - none
     - met
   * - false sync, impulsive noise
     - no record and no cluster in 60 s
     - none
     - met
   * - timing at -9 dB
     - 1,984 of 2,000 synced bursts (99.20%), 99th percentile of the worst
       sample 0.240; floating-point model 99.20%
     - at least 99% within 0.25
     - met
   * - chain fidelity
     - worst error -50.8 dB over 20 bursts
     - at most -45 dB
     - met

.. list-table:: Bursts not synced, of 1,000 a point
   :header-rows: 1

   * - SNR (dB)
     - -16
     - -15
     - -14
     - -13
     - -12
     - -11
     - -10
   * - bit-exact model
     - 733
     - 409
     - 140
     - 25
     - 2
     - 0
     - 0
   * - floating-point model
     - 731
     - 409
     - 140
     - 25
     - 2
     - 0
     - 0

The two bursts missed at -12 dB each had one chirp peak below the threshold.
The refinement does not enter detection or pairing, and the sync rate, the
curve and the false-sync runs gave the same figures as with the earlier
parabola on three magnitudes, which placed 1,967 bursts (98.35%) within 0.25
samples.

The timing split of the same run divides the timing error into bias and
noise. On noise-free bursts the refined peak times lie within 0.003 samples
of the band-limited maximum of :math:`|c|` in both models, and the worst data
sample is set by the start rule, which leaves about :math:`K a^2` even with
exact peak times.

.. list-table:: Timing split, noise-free, 16 peak fractions for each value of a
   :header-rows: 1

   * - :math:`a`
     - Worst sample, float, fixed
     - Peak time error, float, fixed
     - Worst sample from exact peaks
   * - :math:`-4 \cdot 10^{-3}`
     - 0.023, 0.023
     - 0.003, 0.003
     - 0.020
   * - :math:`-2 \cdot 10^{-3}`
     - 0.008, 0.008
     - 0.002, 0.002
     - 0.006
   * - 0
     - 0.001, 0.002
     - 0.001, 0.002
     - 0.000
   * - :math:`+2 \cdot 10^{-3}`
     - 0.004, 0.003
     - 0.001, 0.001
     - 0.002
   * - :math:`+4 \cdot 10^{-3}`
     - 0.014, 0.013
     - 0.001, 0.001
     - 0.013
   * - all 9 values
     - 0.023, 0.023
     - 0.003, 0.003
     - 0.020

.. list-table:: Timing split at -9 dB, 2,000 bursts against their noise-free twins
   :header-rows: 1

   * - Model
     - Within 0.25
     - Bias, worst and rms at the first sample
     - Noise rms, first sample, last sample, peak time
     - Within 0.25 on noise alone
   * - floating-point
     - 99.20%
     - 0.021, 0.0055
     - 0.0906, 0.0508, 0.0721
     - 99.25%
   * - bit-exact
     - 99.20%
     - 0.021, 0.0055
     - 0.0906, 0.0508, 0.0721
     - 99.25%

The miss that is left is noise. The noise on a peak time is close to that of
the exact maximum of :math:`|c|` (Doppler front end microarchitecture,
section "Peak refinement"), and the start rule :math:`T_1 + L \cdot
\mathit{step} + K a` weighs the first peak's error by :math:`1 + (K - L)/D =
1.23` and the second's by :math:`-0.23`, so the first data sample carries
0.091 samples rms.
The same split of the earlier parabola on three magnitudes, in the
floating-point model on the same bursts, gave 98.40% within 0.25, a bias of up
to 0.075 samples and 0.094 samples rms of noise at the first sample.

The reset values serve this refinement. The timing run alone with one more
register write (``scripts/fe_targets.py --only timing --set NAME=VALUE``, the
timing run of ``make fe-targets``) gave the figures below, in both models
alike.

.. list-table:: Timing at -9 dB at other register values
   :header-rows: 1

   * - Write
     - Within 0.25
   * - none (reset values)
     - 1,985 of 2,000 (99.25%)
   * - REF_RATIO = 6,554 (10 dB)
     - 1,977 of 2,000 (98.85%)
   * - REF_RATIO = 41,350 (2 dB)
     - 1,985 of 2,000 (99.25%)
   * - THRESHOLD = 1,638
     - 1,985 of 2,000 (99.25%)

At 10 dB a sampled sidelobe of the replica, raised by noise to within 10 dB of
the peak, is sometimes taken as the reference arrival, and the burst is read
off by the distance of that sidelobe from the peak.

