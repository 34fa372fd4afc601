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
       and the 960-cycle rate are exact. It also issues register accesses,
       resets, sink modes, output triggers, target requests and the final
       check in file order.
   * - converter driver
     - Offers each beat for one cycle, as a converter that cannot wait, and
       flags a beat refused out of reset.
   * - APB host
     - Setup and access phases, byte strobes, random ``pprot`` and a
       ``pslverr`` check against the model. A reset can end with the setup
       phase of an access, so that its access phase falls in the first cycle
       after reset.
   * - demodulator sink
     - Drives ``m_bb_tready`` always high, at random with a given percentage,
       or low for a window. A window can be opened by an output beat (a
       trigger on beat k of burst b) and closed by the stimulus.
   * - monitor
     - Collects the bursts seen on ``m_bb`` with the cycle of every beat,
       closes a burst on TLAST or on reset, and fires the output triggers
       (sink stalls and register writes).
   * - scoreboard
     - Reads the five counters and IRQ_STATUS over APB after the stimulus,
       and takes the first allowed outcome that fits the bursts seen, the
       counters and IRQ_STATUS together.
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
  with a cut beat.
- No burst is lost, duplicated or reordered. A burst may be missing only
  where the test allows a queued record to be dropped at the head, and a
  burst may end without TLAST only at a reset.
- After the stimulus, ``m_bb`` must fall quiet, and SYNCS, UNPAIRED, BUSY,
  CUT, OVERRUN and IRQ_STATUS must read as the model predicts. A cut or drop
  allowed by the test adds one to the expected CUT.
- Every register read in the stimulus returns the model's value (STATUS
  without bit 0) and every access answers ``pslverr`` as the model predicts.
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
       known read data
   * - ``irq``
     - low in reset, and one cycle after each read of IRQ_STATUS equal to the
       OR of the value read and IRQ_ENABLE as last written

Tests
-----

Most tests use replicas of 64 to 256 entries, spacings of a few hundred
samples and a CLUSTER_SPAN of 64, with an input beat every 200 cycles near the
chirps (300 for a replica of 512, 400 for 1,024). Long quiet stretches, where
nothing crosses the threshold, run at 60 to 120 cycles. The outcome options
column gives the number of outcomes written into ``expected.txt`` where more
than one is allowed.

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
       a = +4 and -4 x 10\ :sup:`-3`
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
       tolerance, at a = -2 x 10\ :sup:`-3`
     - FR-2
   * - multipath_ten
     - Ten arrivals 30 samples apart in a span of 480
     - FR-3
   * - multipath_rising
     - A weak direct path and a stronger echo 9 samples later with a span of
       8, so the cluster is extended while its metric rises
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
     - m_bb stalled until the burst's data is overwritten, the cut burst, then
       a burst after release
     -
   * - queued_overwritten
     - As stall_cut with a second record queued, whose data is overwritten
       too, so it is dropped at the head or cut with no sample
     -
   * - overrun
     - Twelve beats one cycle apart; OVERRUN, its cause and the following
       burst (outcome options: the first 4 to 8 beats taken)
     -
   * - enable_mid_burst
     - ENABLE cleared by a write triggered by beat 12 of a stalled burst, which
       must end with a cut beat; a later burst after ENABLE is set again
     - FR-6
   * - enable_queued
     - ENABLE cleared while one burst is stalled and one record queued; the
       burst is cut and the record counted in CUT
     - FR-6
   * - replica_enabled
     - REPLICA_ADDR, REPLICA_DATA and SAMPLE_COUNT writes while enabled are
       refused and change nothing, and the burst that follows is synced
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
   * - reset_mid_burst
     - Reset halfway through a burst's input, a read of VERSION in the first
       cycle after reset, then a burst
     - FR-5
   * - reset_mid_output
     - Reset while a burst is being output (stalled at beat 20), a write of
       THRESHOLD in the first cycle after reset and its read back, then a
       burst
     - FR-5
   * - reset_mid_load
     - Reset after 70 replica entries, a write of REPLICA_ADDR in the first
       cycle after reset, REPLICA_COUNT read as zero, then a full load and a
       burst
     - FR-5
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
       with and without strobes (outcome options: 4 to 8 beats taken)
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
     - Two saturated plateaus pair, so the fraction of each arrival time is
       clamped at one half
     - FR-4

In every test with bursts IRQ_ENABLE is 0x1F, so that the final read of
IRQ_STATUS also checks ``irq``.

Cycle targets
-------------

target_cycles loads the largest replica (1,024 entries) with D = 1,536 and
N = 400, and from the first burst on drives an input beat every 960 cycles.
Two bursts (a = -4 and +4 x 10\ :sup:`-3`) are synced and output while the
input runs, with m_bb always ready. The figures below were measured by
``make test-fe``.

.. list-table:: Cycle targets
   :header-rows: 1

   * - Target
     - Measured as
     - Limit
     - Result
   * - Input rate
     - An input beat every 960 cycles over 21,964 beats while both bursts are
       output, with OVERRUN at 0 and both bursts in full
     - 960 cycles
     - met
   * - Header latency
     - From the input beat that completes the second chirp's cluster (from the
       model) to the transfer of the first header beat, worst of two bursts
     - 8,000 cycles
     - 1,589 cycles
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
beat, a full burst, a reset during a burst, a ``pslverr`` answer and a rising
``irq``. The scenario points are reached by the tests named.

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

Line and branch coverage of the front end and the cover points of its
checkers are measured in Verilator by ``make coverage-fe``, described in the
Front end coverage document.

Not covered
-----------

- A counter clear in the same cycle as an event of that counter, and a cause
  cleared in the cycle of its event, are not checked, because the cycle of
  an input drop is not known from the specification.
- The load of a replica entry by a REPLICA_DATA write that strobes only one
  of its two field bytes is not checked beyond REPLICA_ADDR and
  REPLICA_COUNT.
- Which beats of a back-to-back run the input FIFO takes is not fixed by the
  specification. The outcome options assume the FIFO takes the first four
  to eight beats of a run of twelve.
- STATUS bit 0 is not compared, because detection starts after the replica
  energy measurement, a few cycles after the write that sets ENABLE.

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
       reset_mid_load (fill after reset), replica_length (length beyond the
       entries loaded)
   * - FR-6
     - enable_queued and enable_mid_burst
   * - FR-7
     - not a top-level test; the chain fidelity run of the bit-exact model
   * - FR-8
     - not a top-level test; the timing accuracy run of the bit-exact model
