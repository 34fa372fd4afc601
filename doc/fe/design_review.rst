Doppler front end design review
===============================

The plan of the front end was reviewed before design work by a reviewer who
had only the requirements and the plan. Each finding below is a case that
failed on the plan, with its fix and the test or run that covers it at this
revision. Test names refer to the front end's top-level list
(``make test-fe``) unless another target is named.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by, outcome
   * - FR-1
     - Default format at :math:`a = +4 \cdot 10^{-3}`. Each hyperbolic FM
       peak lands about 4.1 samples early (range-Doppler coupling), so with
       :math:`\mathit{start} = T_1 + L \cdot \mathit{step}` every data sample
       is read 4.1 samples early and the 0.25-sample timing target fails for
       about 94% of bursts.
     - high
     - :math:`\mathit{start} = T_1 + L \cdot \mathit{step} + K a`, with
       :math:`a` from the divider and :math:`K` written with the replica
       (REPLICA_K); the bit-exact model uses the same rule.
     - ``burst_am4``, ``burst_am2``, ``burst_a0``, ``burst_ap2``,
       ``burst_ap4`` compare every output beat with the model: pass. Timing
       accuracy at -9 dB (``make fe-targets``): 98.35% of synced bursts
       within 0.25 samples against the 99% target, missed (the
       floating-point model gives 98.40%), listed in the known issues
   * - FR-2
     - Direct path and an echo 12 samples later at -2 dB, :math:`a = -2
       \cdot 10^{-3}`. Pairing with the peak closest to the nominal spacing
       takes the echo and the Doppler estimate comes out with the wrong sign.
     - high
     - Pairs are made between clusters through their reference arrivals, and
       the earliest fitting earlier cluster is taken.
     - ``multipath_echo``: pass
   * - FR-3
     - Ten arrivals 30 samples apart fill a history of peaks, each of the
       second chirp's arrivals pushes out its own partner, and the burst is
       never synced.
     - high
     - The history holds clusters, each opened by a threshold crossing and
       lasting CLUSTER_SPAN samples.
     - ``multipath_ten``: pass
   * - FR-4
     - A short window ends on the rising edge of a strong echo. The last
       sample is taken as the peak, the parabola is convex and the fraction
       leaves its range.
     - medium
     - A reference arrival is always a local maximum, a cluster is extended
       while the metric still rises at its end, and the fraction is clamped
       to half a sample.
     - ``multipath_rising``: pass; the clamp and the flat parabola in the
       sync unit's own testbench (``make test-fe-sync``): pass
   * - FR-5
     - (a) A burst across the wrap of the 32-bit sample count waits for
       ever. (b) After a reset the correlator reads ring words never written.
       (c) A replica length of 1,024 after 512 entries were loaded reads
       unwritten replica entries.
     - medium
     - Every sample-time comparison is modular. The ring's fill bounds every
       reader and the correlator starts once the fill reaches the replica
       length. A replica length beyond REPLICA_COUNT answers PSLVERR, and
       the replica energy is measured when ENABLE is set.
     - ``count_wrap``, ``reset_mid_burst``, ``reset_mid_output``,
       ``reset_mid_load``, ``replica_length``: pass
   * - FR-6
     - A record waiting in the queue when ENABLE is cleared disappeared
       without being counted.
     - low
     - Each queued record is dropped and counted in CUT.
     - ``enable_queued``, ``enable_mid_burst``: pass
   * - FR-7
     - The best 8-tap Farrow filter reaches only about -48 dB at fraction
       0.5, against the 45 dB chain target.
     - low
     - 8 to 12 taps chosen by the design script, which shows the target
       met; the design has 10 taps of order 4.
     - ``make fe-tables-report`` (interpolator alone: -58.6 dB after
       rounding); chain fidelity of the bit-exact model (``make fe-targets``): -50.8 dB
       against -45 dB, met
   * - FR-8
     - The parabola's bias on magnitudes was given as 0.05 samples; it is
       about 0.06, and the ring margin after the second chirp was
       overstated.
     - low
     - Figures corrected in the plan.
     - timing accuracy of the bit-exact model (``make fe-targets``):
       98.35% within 0.25 samples, missed as for FR-1
