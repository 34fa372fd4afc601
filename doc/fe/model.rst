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

The correlator sums are computed in double precision, which is exact because
every partial sum is an integer below :math:`2^{53}`. ``Sync.feed_block``
skips stretches with no open cluster and no sample above the threshold, and
the unit tests show it equal to feeding one sample at a time. The sync stage
reads its registers from a settings object that the caller may change
between samples, and takes a copy at each completion as the block does. The
queue occupancy at a pairing is supplied by the caller.

``FeModel`` is a transaction-level model of the whole block. Time is counted
in converter beats. A register write listed at beat m is applied after every
effect of the beats before it and before beat m enters the block, and a write
of the pseudo-register ``RESET`` resets the block there. A test must place
each write far enough from the processing of a baseband sample for this order
to hold in the RTL too. Beats that the RTL drops in its input FIFO are given
to the model by index, because the drop depends on cycle timing. The output
side assumes the resampler is never slower than the ring, so a burst advances
as soon as the samples it needs are written. m_bb is ready except in stall
windows given by beat index, and in a stall a burst is cut when the oldest
sample of its next output leaves the readable part of the ring. A record
leaves the queue when its burst starts, so two records can wait behind the
burst in progress. Bursts cut by a clear of ENABLE or by a stall depend on
cycle timing, so a checker compares them as a prefix of the model's full
burst followed by the cut beat.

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
:math:`2^{16}`, the same cluster and pairing rules, magnitudes without the
CORDIC, the parabola without rounding (clamped to half a sample), and the
record arithmetic, Farrow interpolation and rotation without rounding. It
consumes every record at once.

Target measurement
------------------

``scripts/fe_targets.py`` (``make fe-targets``) measures each target of the
model on the default format: a replica of 1,024 samples, D = 4,096, L = 64,
N = 2,944, carrier 24 kHz. The registers are those software would set for
it, and the script prints them.

.. list-table::
   :header-rows: 1

   * - Register
     - Value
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
     - 1,024
     - range-Doppler constant of the sweep
   * - CLUSTER_SPAN, CARRIER
     - reset values
     - 20 ms, 24 kHz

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

``make fe-targets`` (run as ``scripts/fe_targets.py --jobs 2``, fixed seeds)
gave the figures below with the registers of the table above. Five targets
were met and the timing target was missed.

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
     - 1,967 of 2,000 synced bursts (98.35%), 99th percentile of the worst
       sample 0.266
     - at least 99% within 0.25
     - missed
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

The timing miss belongs to the algorithm and not to its arithmetic, because
the floating-point model places 98.40% of the same bursts within 0.25
samples. Near the 99% point the error is noise on the two refined peak
times, and the start :math:`T_1 + L \cdot \mathit{step} + K a` extrapolates
the first peak's error back over K samples, which multiplies it by
:math:`1 + (K - L)/D`, 1.23 for the default format. The two bursts missed at -12 dB each had one chirp peak below the
threshold.

With REF_RATIO at its reset value of 6,554 (10 dB), the timing run
(``scripts/fe_targets.py --only timing --set REF_RATIO=6554``) placed 1,959
of 2,000 bursts (97.95%) within 0.25 samples. A sampled sidelobe of the
replica, raised by noise to within 10 dB of the peak, is then sometimes taken
as the reference arrival, and the burst is read off by the distance of that
sidelobe from the peak.
