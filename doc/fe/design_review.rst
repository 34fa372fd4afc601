Doppler front end design review
===============================

The plan of the front end was reviewed before design work by a reviewer who
had only the requirements and the plan (rows FR-1 to FR-8). The change of the
peak refinement (FR-1, FR-8) was reviewed in the same way, with the
requirements and the changed plan only (rows FR-9 to FR-15). Each finding
below is a case that failed on the plan, with its fix and the test or run that
covers it at this revision. Test names refer to the front end's top-level list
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
       accuracy at -9 dB (``make fe-targets``): 99.20% of synced bursts
       within 0.25 samples in both models, met against the 99% target, with
       the peak refined on a half-sample grid (98.35% with the earlier
       parabola on three magnitudes). The exact maximum of :math:`|c|` gives
       99.35% on the same bursts, so the misses left are noise that no
       refinement of three correlation values removes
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
       while the metric still rises at its end, and the vertex of the
       refinement is clamped to a quarter sample around its centre.
     - ``multipath_rising``: pass; the clamp, a flat grid and :math:`q \leq 0`
       in the sync unit's own testbench (``sync_plateau``, ``make
       test-fe-sync``): pass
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
     - Figures corrected in the plan. The parabola on three magnitudes was
       then replaced by a half-sample grid with a correction table.
     - ``make fe-tables-report``: worst bias on an ideal flat-band peak
       0.0465 samples for the parabola, 0.0010 for the grid with its table.
       Timing split of ``make fe-targets``: noise-free bursts within 0.003
       samples of the exact peak in both models, parabola up to 0.075 on
       the worst data sample; timing accuracy 99.20%, met as for FR-1
   * - FR-9
     - ENABLE cleared while a completion that pairs is in its entry or record
       step. If the completion went on, its push would put a record into the
       emptied queue uncounted, or store a cluster in the cleared history,
       and a stale record could then wait for a count rewritten while
       disabled.
     - high
     - No change to the design. The sequencer is held idle while ENABLE is
       clear and a push needs ENABLE, so a completion in progress ends with
       no history write, record or count (interface specification, section
       "Detection"). The unit document now says so.
     - ``sync_disable_completion`` (``make test-fe-sync``, ENABLE cleared at
       six offsets inside a completion): pass. The record proofs
       (``make formal``, ENABLE free in every cycle): pass
   * - FR-10
     - The half-sample values saturate for correlations of :math:`2^{15}` or
       more, which were not shifted. A peak half way between :math:`t` and
       :math:`t + 1` with :math:`C = 131{,}071` read 0.26 samples instead of
       0.5.
     - medium
     - The normalizing shift also shifts right, by up to two bits, so every
       component is below :math:`2^{16}` and the half-sample values never
       saturate.
     - ``sync_plateau`` (``make test-fe-sync``) drives this corner, and a
       model test checks it by hand (``make test``, ``test-fe-models``):
       pass
   * - FR-11
     - The sample that completes cluster A crosses the threshold and opens
       cluster B. If B's tracking overwrote A's candidates before the entry
       step, A's reference would be chosen against B's metric.
     - medium
     - No change to the design. The completing sample cannot yet be an
       arrival of B, because an arrival is known only at the next sample,
       and the sync unit takes no sample until the completion has ended. A's
       candidates are cleared at its end.
     - ``sync_reopen`` (``make test-fe-sync``): pass
   * - FR-12
     - With :math:`q \leq 0` beside an off-centre maximum the vertex offset
       was 0, so one LSB of a magnitude moved the arrival by a quarter
       sample.
     - low
     - For :math:`j \neq 0` and :math:`q \leq 0` the offset is the clamp
       towards the larger outer magnitude. The case needs magnitudes that a
       local maximum of the metric does not give, and stays defined for
       robustness.
     - ``sync_plateau`` (``make test-fe-sync``) and a model test by hand
       (``test-fe-models``): pass
   * - FR-13
     - The plan text read as if the history aged only after a record, so a
       stray cluster could stay past the count's wrap and pair with a chirp
       :math:`2^{32}` samples later.
     - low
     - No change to the design. The age step runs after every processed
       sample (Doppler front end arithmetic, section "Pairing"). The unit
       document now says so.
     - ``unpaired_age``, ``history_full``: pass; ``sync_ageing`` (``make
       test-fe-sync``): pass
   * - FR-14
     - The plan text said a record takes both refined times from the
       history. If the new cluster were stored before the scan, a full
       history would evict the oldest entry, its partner.
     - low
     - No change to the design. The new cluster's entry stays in the
       calculator and is stored only when it pairs with nothing, after the
       oldest entry leaves. The unit document now says so.
     - ``sync_history_full`` (``make test-fe-sync``), whose second part pairs
       with the oldest of eight entries, and ``history_full``: pass
   * - FR-15
     - The record step's item counts added up to 164 cycles against a stated
       165, so a cycle-exact check from the plan would disagree with the RTL.
     - low
     - The counts in the unit document are those of the RTL, traced in the
       sync unit testbench, and the bounds of the sync checker and the
       record proofs follow from them.
     - ``make test-fe-sync`` and ``make formal`` (task ``progress``):
       pass
