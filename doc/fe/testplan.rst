Doppler front end top-level test plan
=====================================

The top-level testbench drives ``enm_fe_top`` through its converter stream,
its APB port and its output stream, and compares every output beat, the
counters and the interrupt causes with the bit-exact reference model. The
model and the tests are written from the interface specification and the
arithmetic section, without reference to the RTL.

A test has two halves. A generator (``dv/fe/tests/fe_gen.py``) builds the
stimulus of the test from the signal models (chirp, shaped data, chirp, with
time scaling, multipath, noise and clicks), plays it through the reference
model and writes two files into the test's build folder: ``stimulus.txt``,
which the testbench plays, and ``expected.txt``, which holds the bursts,
counters and interrupt causes of every outcome that the specification allows.
The testbench then plays the stimulus against the RTL and checks the result.
``make test-fe`` runs the generator and the simulation of every test in
``dv/fe/tests/top.list``, from random initial state and with assertions on.

Testbench
---------

The testbench is plain SystemVerilog with classes and runs in the simulator
and in Verilator. A test ends with ``TEST PASSED``, or with ``TEST FAILED``
and ``$error``.

.. list-table:: Components
   :header-rows: 1

   * - Component
     - Role
   * - stimulus player
     - Reads ``stimulus.txt`` line by line. It plays each converter beat at
       its own spacing from the beat before, so back-to-back beats (overrun)
       and the 960-cycle rate are exact, and can hold the next beat until
       its cycle number after reset has a given value modulo 4. It also
       issues register accesses, resets, sink modes, output triggers, target
       requests and the final check in file order.
   * - marks and timed writes
     - A mark records a cycle, counted from the end of reset: the first in
       which ``irq`` is high, or that of the last converter beat. A timed
       write has its access phase a given number of cycles after a mark,
       of an earlier run (``irq``) in the same count from the end of its own
       reset, or of the same run (beat), and fails the test when the APB is
       busy in that cycle. A read can follow it back to back, with its
       access phase two cycles after that of the write.
   * - converter driver
     - Offers each beat for one cycle, as a converter that cannot wait, and
       flags a beat refused out of reset.
   * - APB host
     - Setup and access phases, byte strobes, random ``pprot`` and a
       ``pslverr`` check against the model. An access can cross the end of a
       reset in two ways: its setup phase in the last reset cycle, or its
       access phase from the cycle in which reset is asserted. Either must
       complete in the first cycle after reset with ``pready`` high,
       ``pslverr`` low and, for a read, zero data, compared in four states.
   * - demodulator sink
     - Drives ``m_bb_tready`` always high, at random with a given percentage,
       or low for a window. A window can be opened by an output beat (a
       trigger on beat k of burst b), in which case ``m_bb_tready`` is low
       from the next cycle and exactly k + 1 beats of the burst were
       accepted, and closed by the stimulus.
   * - monitor
     - Collects the bursts seen on ``m_bb`` with the cycle of every beat,
       closes a burst on TLAST or on reset, and fires the output triggers
       (sink stalls and register writes).
   * - scoreboard
     - Reads the five counters and IRQ_STATUS over APB after the stimulus,
       and takes the first allowed outcome that fits the bursts seen, the
       counters and IRQ_STATUS together. It keeps ENABLE and REPLICA_LEN as
       written and the cycle of the write that set ENABLE, for STATUS bit 0.
   * - port checker
     - ``dv/fe/bind/enm_fe_top_chk.sv``, bound to ``enm_fe_top``: the stream
       rules on both ports, the APB response rules and the interrupt.
   * - watchdog
     - Fails a test that runs past the cycle limit that the generator writes
       into the stimulus (twice the stimulus length plus 8,000,000 cycles).

Checks
------

Every test applies these checks:

- Every burst equals the model's burst beat for beat, header and samples.
  Where a test allows cuts, a burst may instead be a prefix of the model's
  burst (the whole header and some samples) followed by a cut beat whose count
  equals the samples delivered. A burst the test requires to be cut must end
  with a cut beat. A burst cut because its data was overwritten while
  ``m_bb`` was stalled must deliver exactly the number of samples given in
  the interface specification (section "Cut bursts") from the beats accepted
  before the stall, because ``m_bb_tready`` is high from the end of every
  such stall. A burst cut by a clear of ENABLE while ``m_bb`` is stalled
  must deliver the number of samples, or a number within the bounds, that
  the specification gives for it (section "Detection"). The cut of a queued
  record overwritten at the head is checked as a prefix only.
- No burst is lost, duplicated or reordered. A burst may be missing only
  where the test allows a queued record to be dropped at the head, and a
  burst may end without TLAST only at a reset.
- After the stimulus, ``m_bb`` must fall quiet, and SYNCS, UNPAIRED, BUSY,
  CUT, OVERRUN and IRQ_STATUS must read as the model predicts. A cut or drop
  allowed by the test adds one to the expected CUT.
- Every register read in the stimulus returns the model's value and every
  access answers ``pslverr`` as the model predicts. STATUS bit 0 is compared
  on every read with the rule of the interface specification (section
  "Detection"): one from REPLICA_LEN + 10 cycles after the access phase of
  the write that set ENABLE, zero from the cycle after the write that
  cleared it.
- Where converter beats arrive faster than the input FIFO is served, the
  generator computes which beats are kept from their arrival cycles and the
  FIFO's service (interface specification, section "Converter stream"), and
  the model is fed with exactly those beats.
- Where a SAMPLE_COUNT write is timed against a converter beat, the generator
  finds from the completion cycle of that beat's sample whether the load
  leaves the sample in the old numbering, and gives the write to the model
  after or before that beat (Doppler front end models, section "Bit-exact
  model").
- Every input beat is taken on time. An output trigger that never fires is
  an error.

The port checker asserts throughout:

.. list-table:: Port assertions
   :header-rows: 1

   * - Port
     - Rule
   * - ``s_adc``
     - ``s_adc_tready`` high in every cycle out of reset and low in reset, so
       a beat in the first cycle after reset is taken
   * - ``m_bb``
     - ``m_bb_tvalid`` low in reset, and a beat held with stable data until
       taken
   * - ``m_bb``
     - the start bit on the first header beat only, the marker in it, no
       TLAST inside a header, TLAST on the last sample beat or on a cut beat
       only, the abort bit only with TLAST, and a cut beat after the header
       carrying the number of samples delivered, below N
   * - APB
     - ``pready`` high out of reset, ``pslverr`` only in an access phase,
       known read data, and an access phase after a setup phase in reset
       answered with ``pready`` high, ``pslverr`` low and zero data
   * - ``irq``
     - low in reset, and in the cycle of each read of IRQ_STATUS equal to the
       OR of the value read and IRQ_ENABLE as last written

Register settings
-----------------

The block resets to the operating point of the default format, so a test
writes only what its replica, its format and its subject need. REF_RATIO,
DOPPLER_TOL and CARRIER keep their reset values in every test that is not
about them, the multipath tests included.

.. list-table::
   :header-rows: 1

   * - Tests
     - Registers written
     - Reason
   * - burst_default, burst_default_am4, target_cycles
     - the replica (REPLICA_ADDR, REPLICA_DATA), REPLICA_LEN, REPLICA_K,
       IRQ_ENABLE, CTRL
     - the default format at its operating point
   * - every test with a replica below 1,024 entries
     - in addition THRESHOLD: 19,661 for 64 entries, 13,107 for 128, 9,830
       for 256 and 6,554 for 512
     - the mean metric of noise alone is about 1/R, so a shorter replica needs
       a higher threshold than the reset value
   * - every test with classes of its own
     - in addition FORMAT_D, FORMAT_L and FORMAT_N of each class used
     - short spacings keep simulations short
   * - tests whose chirps lie closer than 960 samples (twice the reset span)
     - in addition CLUSTER_SPAN 64
     - each chirp's cluster must complete well before the next chirp
   * - multipath_rising, random_bursts
     - CLUSTER_SPAN 8, or a random span
     - the span is the subject
   * - multipath_many
     - THRESHOLD 1,600
     - weak paths must cross the threshold to fill the candidate store
   * - corr_saturation, saturated_pair
     - CARRIER, THRESHOLD 0xFFFF, CLUSTER_SPAN 16, FORMAT_D0
     - the carrier phase is held to saturate the ddc, and only saturated
       windows may pass
   * - pair_race, replica_enabled, replica_enabled_strobes, replica_length,
       count_wrap, status_detect, count_load_complete, count_load_waiting,
       count_load_sweep, count_load_fill, the register tests and the reset
       tests
     - the registers named in their rows below
     - the register is the subject
   * - format_unused_class, format_unused_span
     - FORMAT_D, FORMAT_L and FORMAT_N of class 0, and FORMAT_D of one more
       class with its FORMAT_N left at 0
     - a class with N at 0 is the subject

For multipath_echo, multipath_ten, multipath_rising and multipath_many the
generator also checks that the model reads the burst off the path that the
test means: the header's :math:`T_1` lies within one sample of that path's
first chirp peak (truth of the signal model) and :math:`a` within
:math:`3 \times 10^{-4}` of the scale. That path is the direct one, except
in multipath_many, where it is the first path above REF_RATIO, 8 samples
later.

Tests
-----

Most tests use replicas of 64 to 256 entries and spacings of a few hundred
samples, with an input beat every 200 cycles near the chirps (300 for a
replica of 512, 400 for 1,024). Long quiet stretches, where nothing crosses
the threshold, run at 40 to 120 cycles. Only pair_race writes more than one
outcome into ``expected.txt``.

.. list-table:: Test list
   :header-rows: 1

   * - Test
     - What it checks
     - Review rows
   * - burst_am4, burst_am2, burst_a0, burst_ap2, burst_ap4
     - One burst each at a of -4, -2, 0, +2 and +4 x 10\ :sup:`-3` (replica
       256, D 1,024, N 640), every beat and the range-Doppler correction
       with K from the replica
     - FR-1
   * - burst_default, burst_default_am4
     - The default format (replica 1,024, D 4,096, L 64, N 2,944) at
       a = +4 and -4 x 10\ :sup:`-3`, every other register at reset
     - FR-1
   * - format_classes
     - Eight classes, one burst each in random order, class field and N per
       class
     -
   * - layout_ahead
     - Both chirps ahead of the data, so the resampler waits for samples not
       yet written
     -
   * - bursts_close
     - Two bursts with eight samples of quiet between them
     -
   * - chirp_during_output
     - A burst with its data behind both chirps, output at 60% ready, while
       the next burst's first chirp arrives in the middle of that data
     -
   * - multipath_echo
     - An echo 8 samples after the direct path at -2 dB, inside the
       tolerance, at a = -2 x 10\ :sup:`-3`; the burst is read off the
       direct path
     - FR-2
   * - multipath_ten
     - Ten arrivals 30 samples apart in the reset span of 480; the burst is
       read off the direct path
     - FR-3
   * - multipath_rising
     - A direct path 2.5 dB below an echo 8 samples later, with a span of 8.
       Both chirps' clusters open one sample before the direct path's peak
       and are extended while the metric rises into the echo, and the direct
       path stays the reference at the reset REF_RATIO
     - FR-4
   * - noise_only, noise_impulsive
     - 0.15 s of noise alone, and with clicks 20 dB above the noise at 100 per
       second, with no sync
     -
   * - unpaired_age
     - Chirp pairs whose spacing fits no class, aged out and counted
     -
   * - history_full
     - Twelve clusters within the ageing span, so the history overflows
     -
   * - queue_busy
     - m_bb stalled from the first burst's beat 12 while three more pair, the
       last finding the queue full (BUSY and a gap in the sequence numbers),
       then every queued burst output in full
     -
   * - stall_cut
     - m_bb stalled after beat 12 until the burst's data is overwritten, the
       cut burst with exactly the samples that the specification gives for
       13 beats accepted, then a burst after release
     -
   * - queued_overwritten
     - As stall_cut, cut count included, with a second record queued, whose
       data is overwritten too, so it is dropped at the head or cut with no
       sample
     -
   * - overrun
     - Runs of 12, 24, 79 and 77 beats in consecutive cycles. In the last
       two the first beat taken completes a baseband sample: with an odd
       count the ring's write slot delays the ddc by 3 cycles, which keeps
       the run's last beat out, and with an even count the run's last beat
       is the one kept after the sample is written. After each run four
       single beats, each followed by a read of SAMPLE_COUNT, show the beats
       kept modulo 4. A run of 24 beats inside the data of a burst, whose
       output shows which beats were kept. OVERRUN and its cause are exact
     -
   * - enable_mid_burst
     - ENABLE cleared by a write triggered by beat 12 of a burst stalled from
       the same beat, two cycles into the stall, so the burst must end with
       a cut beat after 5 to 8 samples; a later burst after ENABLE is set
       again
     - FR-6
   * - enable_queued
     - ENABLE cleared while one burst is stalled after beat 12 and one record
       queued, long after the block has filled, so the burst is cut after
       exactly 8 samples and the record counted in CUT
     - FR-6
   * - replica_enabled
     - REPLICA_ADDR, REPLICA_DATA and SAMPLE_COUNT writes while enabled are
       refused and change nothing, and the burst that follows is synced
     -
   * - replica_enabled_strobes
     - REPLICA_DATA written with each of the 16 strobe patterns while
       enabled, first with REPLICA_ADDR equal to REPLICA_COUNT (128) and then
       at entry 5 of the replica. Every write with a strobe is refused, also
       with only bytes 2 and 3 strobed, the write without strobes succeeds,
       and REPLICA_ADDR and REPLICA_COUNT read unchanged after each. The
       burst that follows is synced with the replica as loaded
     -
   * - replica_length
     - ENABLE refused with REPLICA_COUNT below REPLICA_LEN, REPLICA_LEN above
       the entries loaded, below 64 or above 1,024 refused, then a burst with
       a replica of 512
     - FR-5
   * - pair_race (six seeds)
     - FORMAT_L0, FORMAT_N0 or REPLICA_K written 0 or 7 input beats and a
       seeded number of cycles after the beat that completes the second
       cluster; the record must use the old value or the new one entirely
       (outcome options: before and after)
     -
   * - count_wrap
     - SAMPLE_COUNT loaded so that the count wraps between the two chirps
     - FR-5
   * - count_load_complete
     - From reset with ENABLE clear, four beats 300 cycles apart, a write of
       0x12345670 to SAMPLE_COUNT with its access phase 72 cycles after the
       fourth beat, so the load acts in the cycle in which sample 0
       completes, and four more beats. FILL reads 0 and SAMPLE_COUNT
       0x12345670 after sample 0 is written, then 1 and 0x12345671 after the
       next sample
     - FR-5
   * - count_load_waiting
     - As count_load_complete with sample 1, whose odd count waits 3 cycles
       for the ring's write slot, and a load acting in the second cycle of
       that wait. FILL and SAMPLE_COUNT are read after it and after each of
       the next two samples
     - FR-5
   * - count_load_sweep
     - The load's cycle from 3 cycles before a sample's completion to 3
       cycles after its acceptance, for an even sample (8 cycles) and for an
       odd one that waits 3 cycles for its write slot (11 cycles). Each point
       starts a numbering of the sample's parity with a load away from any
       sample and loads a count of the same parity around the sample. FILL
       and SAMPLE_COUNT are read after that sample and after the next
     - FR-5
   * - count_load_fill
     - The load cycles of count_load_sweep, each with a sample of the current
       numbering in the ring first (FILL reads 1) and FILL read back to back
       behind the SAMPLE_COUNT write, so its access phase is the cycle after
       the one in which the load acts. FILL must read 0 there, and
       SAMPLE_COUNT and FILL are read after the sample and after the next
     - FR-5
   * - format_unused_class
     - Class 0 with D 200 and N 8, FORMAT_D2 150 with FORMAT_N2 left at 0,
       replica 64. A burst with its chirps 150 samples apart pairs with
       nothing and both clusters age out, then a burst with its chirps 200
       apart is output whole in class 0 with TLAST
     -
   * - format_unused_span
     - Class 0 as in format_unused_class and FORMAT_D3 6,144 with FORMAT_N3
       left at 0, so the ageing span stays 202 from the start of detection
       and after each completion. STATUS and UNPAIRED read 300 samples after
       a chirp pair 400 samples apart show both clusters aged out, and a
       burst of class 0 follows
     -
   * - reset_mid_burst
     - Reset halfway through a burst's input, a read of VERSION whose setup
       phase is in the last reset cycle (it reads zero), then a burst
     - FR-5
   * - reset_mid_output
     - Reset while a burst is being output (stalled at beat 20), a write of
       THRESHOLD across the end of reset, which changes nothing, and its
       read back, then a burst
     - FR-5
   * - reset_mid_load
     - Reset after 70 replica entries, a write of REPLICA_ADDR across the end
       of reset, REPLICA_COUNT and REPLICA_ADDR read as zero, then a full
       load and a burst
     - FR-5
   * - reset_apb_across
     - Seventeen accesses, each across the end of a reset of its own, once
       with the setup phase in the last reset cycle and once with the access
       phase from the assertion of reset: writes that would change a
       register, load a replica entry, set ENABLE or answer ``pslverr``, and
       reads of mapped, unmapped and unaligned addresses. Each completes in
       the first cycle after reset with ``pready`` high, ``pslverr`` low and
       zero read data, and the registers read back at reset. Then an access
       whose setup phase is the first cycle after reset takes effect, and a
       burst is synced
     -
   * - status_detect
     - STATUS bit 0 read every second cycle across the end of the replica
       energy measurement for REPLICA_LEN 64, 65 and 128, twice each with a
       shift of one cycle; a clear before the end, a second write of ENABLE
       and a write without byte 0 that leave the measurement running, and
       converter beats during it
     -
   * - clear_syncs, clear_unpaired, clear_busy, clear_cut, clear_overrun
     - For each counter, a COUNTER_CLEAR write with its access phase one
       cycle before, in and one cycle after the event cycle, and the same
       for an IRQ_STATUS write-one of its cause (section "Same-cycle
       clears")
     -
   * - target_cycles
     - The three cycle targets (below)
     -
   * - regs_reset
     - The reset value of every word address up to 0x0FC, unmapped and
       unaligned addresses answered with ``pslverr``
     -
   * - regs_access
     - Every address written with five patterns and read back: read-only,
       write-only and illegal values answered as specified
     -
   * - regs_strobes
     - Every writable register written through each byte lane and pairs of
       lanes, with no strobe and with all, and REPLICA_DATA with and without
       its field bytes strobed
     -
   * - regs_random (two seeds)
     - 600 random accesses with random strobes, checked as they go
     -
   * - regs_counters
     - OVERRUN saturated at 0xFFFF by 70,000 back-to-back beats, kept by
       COUNTER_CLEAR writes of other bits or without byte 0 strobed, cleared
       by its own bit, and counted again by a run of twelve beats; the
       OVERRUN cause with IRQ_ENABLE off and on, and its write-one-to-clear
       with and without strobes
     -
   * - random_bursts (three seeds)
     - Three bursts with a random replica length, class, a, SNR, up to two
       echoes, layout, CLUSTER_SPAN and m_bb readiness
     -
   * - corr_saturation
     - The correlator output driven to its positive limit by a saturated ddc
       and a replica of (-128, -128); the one arrival ages out as UNPAIRED
     -
   * - multipath_many
     - A weak first path below REF_RATIO and eleven later paths, so the
       reference scan skips a candidate and the candidate store fills
     - FR-3
   * - saturated_pair
     - Two saturated plateaus pair. The magnitude at each arrival equals the
       one after it, so the vertex is clamped half a sample late
     - FR-4
   * - saturated_flat_pair
     - Two saturated plateaus pair with a first replica entry of (-1, -1), so
       the arrival and both neighbours are equal after the normalizing shift
       (a flat peak). The generator requires the model's header to give a
       fraction of 0 for :math:`T_1`, a step of exactly 1 and :math:`a = 0`,
       and every m_bb beat is compared with the model. The interpolator of
       release 1.0 gave :math:`T_1` half a sample early here
     - FR-4
   * - corr_wait
     - The longest replica, and three runs of 12 beats 40 cycles apart in
       quiet input while detection is active, so the correlator's pending
       sample holds the next one in the ring. The checker
       ``enm_fe_wait_chk``, bound to the top in every RTL test, asserts the
       bound of the interface specification (section "Converter stream"),
       :math:`R + 636` cycles, on every wait of an offered sample on
       ``corr_ready`` and prints the longest. With ``+CORR_WAIT`` (this
       test only) it fails when no sample waited. A burst follows, and no
       beat is dropped
     -

In every test with bursts IRQ_ENABLE is 0x1F, so that the final read of
IRQ_STATUS also checks ``irq``.

Same-cycle clears
-----------------

The cycle of a counter's event cannot be computed from the stimulus, but it
depends only on the reset, the converter beats, ``m_bb_tready`` and the
register writes other than IRQ_STATUS, IRQ_ENABLE and COUNTER_CLEAR
(interface specification, section "Counters and interrupt"). Each clear test
therefore plays one run from reset with only the counter's cause enabled and
marks the first cycle in which ``irq`` is high, which is the cycle after the
event cycle. It then repeats that run six times from reset, each time with
one write whose access phase is one cycle before the event cycle, in it or
one cycle after it, first COUNTER_CLEAR and then IRQ_STATUS. The counter and
IRQ_STATUS are read after each run and compared with the model, which sees
the clear before the event for a counter clear one cycle early and for a
cause clear one cycle early or in the event cycle, and after it otherwise.
A counter cleared in its event cycle must therefore read zero and a cause
cleared in its event cycle must stay set.

.. list-table::
   :header-rows: 1

   * - Test
     - Event
   * - clear_syncs
     - a record queued by a burst's pairing
   * - clear_unpaired
     - the first of two clusters of a chirp pair 180 samples apart, which
       fits no class, leaving the history by age
   * - clear_busy
     - the fourth pairing while ``m_bb`` is held from the start, so the first
       burst keeps two records queued
   * - clear_cut
     - a burst held before its first beat until its data has been
       overwritten, cut after the stall ends
   * - clear_overrun
     - the sixth of six beats in consecutive cycles into an empty FIFO, with
       detection off

Cycle targets
-------------

target_cycles plays two bursts of the default format (a = -4 and
+4 x 10\ :sup:`-3`, 10 dB) with every register but the replica,
REPLICA_LEN, REPLICA_K and IRQ_ENABLE at reset and m_bb always ready. The
input beats come every 960 cycles from 400 beats before the pairing of each
burst to 400 beats after it, which covers the output of the burst, and every
400 cycles elsewhere, to keep the test short. The figures below were
measured by the command of ``make test-fe``.

.. list-table:: Cycle targets
   :header-rows: 1

   * - Target
     - Measured as
     - Limit
     - Result
   * - Input rate
     - An input beat every 960 cycles or less over 45,976 beats, 1,600 of
       them 960 cycles apart while the bursts are paired and output, with
       OVERRUN at 0 and both bursts in full
     - 960 cycles
     - met
   * - Header latency
     - From the input beat that completes the second chirp's cluster (from the
       model) to the transfer of the first header beat, worst of two bursts
     - 8,000 cycles
     - 1,713 cycles
   * - Output rate
     - Largest gap between the transfers of consecutive sample beats, worst of
       two bursts, whose data is in the ring when the header leaves
     - 64 cycles
     - 52 cycles

The gap from the last header beat to the first sample beat (95 cycles) holds
the resampler's pipeline fill and is reported but not held to the 64-cycle
limit, which is read as a rate.

Cover points
------------

The port checker carries cover properties for backpressure on ``m_bb``, a cut
beat, a full burst, a reset during a burst, a ``pslverr`` answer, an access
phase after a setup phase in reset and a rising ``irq``. The scenario points
are reached by the tests named.

.. list-table:: Scenario cover points
   :header-rows: 1

   * - Point
     - Test
   * - both pair_race outcomes, old value and new value
     - pair_race (three seeds each)
   * - burst cut after a stall, and a queued record dropped at the head
     - stall_cut, queued_overwritten
   * - BUSY with a gap in the sequence numbers
     - queue_busy
   * - OVERRUN from back-to-back beats, and saturation
     - overrun, regs_counters
   * - UNPAIRED by ageing and by a full history
     - unpaired_age, history_full
   * - a burst ended by reset without a cut beat
     - reset_mid_output
   * - sample count wrap inside a burst
     - count_wrap
   * - cluster extended past its span
     - multipath_rising
   * - a counter clear and a cause clear in the event cycle, for each of the
       five counters and causes
     - clear_syncs, clear_unpaired, clear_busy, clear_cut, clear_overrun
   * - an APB access across the end of reset, setup phase in reset and
       access phase from the assertion of reset
     - reset_apb_across
   * - STATUS bit 0 read in the cycle before and the cycle in which it rises
     - status_detect
   * - an odd-count sample waiting for the ring's write slot while the FIFO
       is full
     - overrun
   * - a cluster with no arrival, discarded
     - multipath_rising
   * - a SAMPLE_COUNT load in the completion cycle of a sample, and while an
       odd-count sample waits for its write slot
     - count_load_complete, count_load_waiting, count_load_sweep,
       count_load_fill
   * - a class with D set and N at 0, for pairing and for the ageing span
     - format_unused_class, format_unused_span

Line and branch coverage of the front end and the cover points of its
checkers are measured in Verilator by ``make coverage-fe``, described in the
Front end coverage document.

Sync unit testbench
-------------------

The sync unit testbench (``make test-fe-sync``) drives metric streams into
``enm_fe_sync`` with its checker bound and compares every record, every event
pulse and the history count after every sample with the sync stage of the
bit-exact model. Its directed and random tests are described in the Sync unit
document, section "Verification". The tests below cover rows of the design
review.

.. list-table:: Sync unit tests for the design review
   :header-rows: 1

   * - Test
     - What it checks
     - Review rows
   * - sync_disable_completion
     - ENABLE is cleared 20, 150, 300, 410, 500 and 570 cycles after the
       sample that completes a pairing cluster, which places it in the span,
       entry, pair and record steps of a completion of about 590 cycles (nine
       candidates tried, partner the newest of eight entries). With none, one
       or two records queued, the queued records are cut and no record, BUSY
       or UNPAIRED follows, the history and queue are empty 1,000 cycles after
       the sample, and the pair after ENABLE is set again carries the
       sequence number that excludes the abandoned pairings.
     - FR-9
   * - sync_reopen
     - The sample after a cluster's end is above the threshold and completes
       the cluster, once with a metric equal to that of the end sample (itself
       an arrival) and once lower, and opens a cluster of a reverberation
       stronger than the completed one. The completed cluster pairs as second
       and as first chirp, and its reference and strongest metric are those
       of its own arrivals.
     - FR-11
   * - sync_history_full
     - After the first part (ten clusters unpaired, then a pair with the
       oldest of seven entries), nine unpaired clusters fill the history and
       the next cluster pairs with the oldest of the eight entries, so the
       record is made and the new cluster is not stored.
     - FR-14
   * - sync_full_take
     - Two records wait with the sink closed, and the testbench raises ready
       in the cycle of the third pairing's push, which the testbench requires
       to meet a queue of two. The record is queued (a record, no BUSY), and
       a fourth pairing with no take is dropped as BUSY.
     -

Not covered
-----------

- The load of a replica entry by a REPLICA_DATA write that strobes only one
  of its two field bytes is not checked beyond REPLICA_ADDR and
  REPLICA_COUNT.
- Which converter beats are kept is exact only while the correlator and the
  sync unit never hold the ring, so the overrun runs are placed where they
  are idle. The positions of the kept beats show at the ports only through
  the data of a burst, which only the last run of overrun covers. The wait
  itself is measured by ``corr_wait`` with the longest replica only, where
  the correlator's own time dominates; no test holds a sample back behind a
  cluster completion with a short replica.
- The same-cycle clear tests rely on the event cycle being the same in every
  run from reset, as the specification states. Clears are placed only one
  cycle around the event cycle.
- The pairing that meets a full queue in the cycle the resampler takes the
  head is tested in the sync unit testbench (``sync_full_take``) only, not
  at the top level.

Known issues
------------

``dv/fe/tests/known_issues.list`` holds the tests that fail on a known design
issue, each with its reason. They run and are reported but do not fail
``make test-fe``. The list is empty at this revision.

Design review coverage
----------------------

.. list-table::
   :header-rows: 1

   * - Row
     - Covered by
   * - FR-1
     - burst_am4 to burst_ap4 and burst_default compare every output sample,
       so the start correction with K is checked bit for bit
   * - FR-2
     - multipath_echo
   * - FR-3
     - multipath_ten
   * - FR-4
     - multipath_rising
   * - FR-5
     - count_wrap (wrap), reset_mid_burst, reset_mid_output and
       reset_mid_load (fill after reset), count_load_complete,
       count_load_waiting, count_load_sweep and count_load_fill (fill after a
       SAMPLE_COUNT load), replica_length (length beyond the entries loaded)
   * - FR-6
     - enable_queued and enable_mid_burst
   * - FR-7
     - not a top-level test; the chain fidelity run of the bit-exact model
   * - FR-8
     - not a top-level test; the timing accuracy run of the bit-exact model
