Array beamformer top-level test plan
====================================

The top-level testbench drives ``enm_bf_top`` through its converter stream,
its APB port and its beam stream, and compares every accepted beam beat, every
APB response and the interrupt in every cycle with the bit-exact reference
model (``dv/bf/model/bf_model.py``). The tests are written from the interface
specification without reference to the RTL.

A test has two halves. The generator (``dv/bf/tests/bf_gen.py``) builds the
stimulus of the named scenario, runs it through the model and writes the
stimulus and the expected outcome into the test's build folder. The testbench
then plays the stimulus against the RTL cycle by cycle and checks the result.
``make test-bf`` runs both halves for every line of ``dv/bf/tests/top.list``
(a name and a fixed seed), from random initial register state, with the bound
checkers of ``dv/bf/bind`` in place.

Cycles are numbered as in the model: cycle 0 is the first cycle after the
initial reset, which lasts four cycles, and every later reset, stall, beat
and access is given by its cycle number.

Stimulus
--------

A scenario is built from these parts:

* a converter model that sends frames of 16 beats at a set period, with the
  beats in consecutive cycles or spread out, and with framing faults on
  request (TLAST on beat 1 to 15, or beat 16 without TLAST),
* the acoustic field (``dv/bf/model/bf_field.py``), which gives plane waves
  from set bearings with exact fractional delays, band-limited signals, noise
  on every element and dead elements, and converts a bearing to the STEER
  delays of a beam,
* APB sequences: STEER, masks, COMMIT, CTRL, IRQ_ENABLE, clears and reads,
  each requested for a cycle, and some placed so that their access phase
  falls in an exact cycle,
* intervals in which ``m_beam_tready`` is low, and intervals of reset.

Some scenarios run the model once on their stimulus to learn event cycles
(pass starts, latches, drops, clips) and then add the accesses that must meet
those events. Every scenario also states the conditions that make it cover
its case, for example that the first pass after a swap drops its group, and
the generator stops with an error when the model's outcome does not meet
them, so a test cannot pass without exercising its case.

.. list-table:: Files written by the generator
   :header-rows: 1

   * - File
     - Lines
   * - ``stim.txt``
     - end cycle, watchdog limit, notes and target requests
   * - ``beats.txt``
     - converter beats: cycle, data, TLAST
   * - ``apb.txt``
     - accesses: requested cycle, direction, address, data, strobes, and
       from the model the completion cycle, read data and ``pslverr``
   * - ``stalls.txt``, ``resets.txt``
     - first and last cycle of each interval
   * - ``expect_beats.txt``
     - accepted beam beats: cycle, data, TDEST, TUSER, TLAST, and the last
       input beat of the frame for the latency target
   * - ``expect_irq.txt``
     - every change of ``irq``, starting with its value in cycle 0

Every file begins with a count line, and a file that is missing, holds an
unparsed line or holds a different number of entries fails the test.

Testbench
---------

The testbench (``dv/bf/tb``) is plain SystemVerilog with classes. Each
component runs as its own process on the rising clock edge, samples the
ports of the cycle that ends there and drives its signals for the next cycle.

.. list-table:: Components
   :header-rows: 1

   * - Component
     - Role
   * - reset driver
     - Holds ``rst_n`` low before cycle 0 and in the reset intervals. It
       drives ``rst_n`` at the falling edge, because a change at the rising
       edge would race the disable condition of the bound assertions.
   * - converter driver
     - Offers each beat in its own cycle and random data and TLAST with
       ``s_arr_tvalid`` low otherwise. It checks that ``s_arr_tready`` is high
       in every cycle out of reset and low in every reset cycle after the
       first.
   * - APB host
     - Places the setup phase of access k in the later of its requested
       cycle and the cycle after access k - 1 completed, holds the access
       phase until ``pready`` is high, and drives random ``pprot`` and, while
       idle, random address and data. It checks the completion cycle,
       ``pslverr`` and, for reads, ``prdata`` of every access in four states.
   * - beam sink
     - Drives ``m_beam_tready`` low in the stall intervals and high otherwise.
   * - scoreboard
     - Compares every accepted beam beat in order with the model (cycle,
       data, TDEST, TUSER, TLAST), fails an extra or missing beat, checks that
       ``m_beam_tvalid`` is low in reset and that a waiting beat is held
       stable, and measures the latency of the beats of measured frames.
   * - irq checker
     - Compares ``irq`` with the model in every cycle from cycle 0 and
       records its rising edges.
   * - watchdog
     - Fails a test that runs past the limit in ``stim.txt`` (the end cycle
       plus 20,000).
   * - targets
     - Evaluates the cycle targets requested in ``stim.txt`` and prints the
       measured figures.

A test ends with ``TEST PASSED``, or with the error count, ``TEST FAILED``
and ``$error``.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``broadside``
     - Plane wave from broadside with noise, reset steering (delay 0, weight
       1/16), all beams, meter window of 16 passes, every register read at
       the end.
   * - ``steered``
     - Eight beams at bearings from -55 to 50 degrees with fractional delays,
       two sources at different levels, read-back of STEER.
   * - ``fan_moving``
     - A fan of eight beams from -52.5 to 52.5 degrees and a source that steps
       from -60 to 60 degrees during the test.
   * - ``dead_element``
     - A dead element muted in CHAN_MASK, so its taps are zero in every beam.
   * - ``commit_midstream``
     - A second COMMIT with new delays and a new beam mask while frames flow,
       the swap at a pass boundary and the mark on the first group of the new
       set, STATUS while pending and after.
   * - ``br1_disable_at_swap``
     - BR-1 (a). Generation ends 100 cycles into pass k and ENABLE is cleared
       50 cycles into it. The swap waits for the end of pass k, a COMMIT while
       still pending is refused and the next one is accepted.
   * - ``br1_enable_before_swap``
     - BR-1 (b). COMMIT while disabled, ENABLE set 9,000 cycles later, and
       generation ending 200 cycles into a pass, so the swap waits for it.
   * - ``br2_disable_before_pass``
     - BR-2. ENABLE cleared with its access phase in cycles W + 13 and
       W + 14 (line write abandoned), W + 15 (frame written but not taken)
       and W + 16 (frame taken, its group still output).
   * - ``br3_toggle_in_pass``
     - BR-3. ENABLE cleared and set again two cycles later at 2, 100 and 500
       cycles into a pass and in its busy tail, with the meter running.
   * - ``br4_overrun``
     - BR-4. Frames every 300 cycles with consecutive beats, then with beats
       18 cycles apart, then every 545 cycles, and the recovery at 960.
   * - ``br5_swap_fifo_full``
     - BR-5. ``m_beam`` stalled across a swap, so the first pass of the new
       set drops its group and the next group carries the mark, then an
       overrun.
   * - ``br5_marks``
     - BR-5. Marks after an overrun, an early TLAST, a missing TLAST and a
       dropped group.
   * - ``br6_framing``
     - BR-6. TLAST on beats 1, 2, 5, 9 and 15, and missing TLAST, alone and
       followed by a frame with TLAST on its first beat, with consecutive and
       spread beats. The frame after an early TLAST is taken.
   * - ``br7_meter``
     - BR-7. Meter windows of 16 passes, a swap inside a window, and ENABLE
       cleared and set inside a window, with METER_SEQ and results read.
   * - ``stall_drop``
     - A stall of seven frames that drops groups, then short random stalls,
       DROPS and the DROP cause.
   * - ``clip``
     - Weights summing above one on a coherent signal at -3 dBFS, positive
       and negative, with clipped beams masked off so that CLIPS counts only
       enabled beams, then CLIPS and the cause cleared.
   * - ``refused_writes``
     - Every row of the refused-writes table, the strobe rules (partial STEER
       strobes, no strobes, a BEAM_MASK byte that makes the mask zero), writes
       to read-only, unmapped and unaligned addresses, writes in the last
       pending cycle (the swap cycle) and the first after it.
   * - ``reg_reset``
     - Reset values of every register and some STEER entries, read-back with
       patterns and single strobes, and the reset values again after a
       reset.
   * - ``reset_pass``
     - Reset 200 cycles into a pass, a STATUS read set up in the first cycle
       after reset, then a new bring-up and frames.
   * - ``reset_generation``
     - Reset 5,000 cycles into generation, a STATUS read in the first cycle
       after reset, then a new commit.
   * - ``reset_group``
     - Reset while a group is partly accepted (three beats taken, the sink
       stalled), an IRQ_STATUS read in the first cycle after reset.
   * - ``reset_apb``
     - Accesses whose setup phase falls in reset, a STEER read caught in its
       wait states, and accesses set up in the first cycle after reset.
   * - ``clear_before``, ``clear_in``, ``clear_after``
     - Counter and cause clears with their access phase one cycle before, in
       and one cycle after the event cycle, for overruns, framing errors,
       drops, clips, the swap and the meter latch, the event cycles taken
       from the model's event log.
   * - ``meter_latch_read``
     - Reads of METER_SEQ and meter results one and two cycles before, in and
       after the latch cycle.
   * - ``meter_channels``
     - A different noise level on every channel (500 times the channel number
       plus one, RMS) and eight distinct bearings, a window of 16 passes, and
       every METER_CHAN and METER_BEAM result read after each of the first two
       latches.
   * - ``random``
     - Random steering, masks, meter window, frame period and beat spacing,
       framing faults, stalls, an ENABLE toggle and reads, on twelve seeds.
   * - ``meet_swap_in``, ``meet_swap_after``
     - Four swaps: one in the cycle a pass would start (the pass starts in
       S + 1 and its group is marked), one held by a pass to P + 512 and two
       between passes in c + 14,400. A BEAM_MASK, STEER, CHAN_MASK and COMMIT
       write has its access phase in S (refused, no further swap) or in
       S + 1 (accepted, the COMMIT swaps again).
   * - ``meet_enable_clear``
     - ENABLE cleared with its access phase in a pass start (the pass runs
       and its group is output) and in W + 15 (the written frame is discarded
       with no group and no count).
   * - ``meet_frames``
     - A frame's first beat in W + 15 of the line write that frees a buffer
       while the other buffer holds a frame (overrun, whose event cycle is a
       pass start) and in W + 16 (taken), and a framing error whose event
       cycle is a pass start. The mark goes to the next group in both cases.
   * - ``meet_fifo``
     - Four groups held by a stall, released so that the oldest group's last
       beat is accepted in the next pass start (group dropped, next group
       marked) or one cycle before it (group placed).
   * - ``meet_meter``
     - METER_SEQ read in a latch cycle and in the cycle after another, a beam
       result read two cycles before, in and two cycles after a latch, and a
       channel result read two cycles before and one cycle after a latch.
   * - ``meet_steer_read``
     - Back-to-back STEER reads at the start, middle and end of generation,
       shifted by one cycle after every 112 cycles so that every phase of a
       read meets the generator's fetches, then beams of the random set with
       one beam masked.
   * - ``targets``
     - The three cycle targets below.

Targets
-------

The ``targets`` test measures the block's targets on the RTL and prints the
figures in its log.

.. list-table::
   :header-rows: 1

   * - Target
     - Measurement
   * - a frame every 960 cycles, 16 channels and 8 beams, none dropped
     - Frames every 960 cycles through the test with every beam enabled. The
       generator requires no drop, overrun or framing error in the model's
       log, and the testbench requires DROPS and OVERRUNS to read zero at the
       end and one group out for every frame taken.
   * - every beam sample within 640 cycles of its frame's last input beat
     - For every beam beat, the cycle of its handshake minus the cycle of the
       last beat of its frame, with ``m_beam_tready`` high. The worst value
       over every beat must not exceed 640.
   * - a commit swapped within 16,384 cycles of its COMMIT write
     - A COMMIT while frames flow every 960 cycles, with only the
       COMMIT_DONE cause enabled. The swap cycle is the cycle before ``irq``
       rises, and its distance from the COMMIT access phase must not exceed
       16,384.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - swap delayed by a running pass
     - ``br1_disable_at_swap``, ``br1_enable_before_swap``
   * - swap while disabled in exactly c + 14,400
     - ``clear_before``, ``clear_in``, ``clear_after``
   * - write into the line abandoned by ENABLE cleared
     - ``br2_disable_before_pass``
   * - written frame discarded before its pass
     - ``br2_disable_before_pass``
   * - ENABLE set while a pass is busy
     - ``br3_toggle_in_pass``
   * - overrun at a frame's first beat
     - ``br4_overrun``, ``br5_swap_fifo_full``, ``br5_marks``
   * - first pass after a swap dropped
     - ``br5_swap_fifo_full``
   * - TLAST on beat 1, early TLAST, missing TLAST
     - ``br6_framing``, ``br5_marks``, ``random``
   * - meter window restarted by a swap and by ENABLE
     - ``br7_meter``
   * - group dropped with the output FIFO full
     - ``stall_drop``, ``br5_marks``
   * - clipped sample of an enabled and of a masked beam
     - ``clip``
   * - each refused write
     - ``refused_writes``
   * - STEER read with two wait states
     - ``reg_reset``, ``refused_writes``, ``reset_apb``
   * - access set up in reset, access phase crossing reset
     - ``reset_apb``
   * - clear one cycle before, in and after an event
     - ``clear_before``, ``clear_in``, ``clear_after``
   * - read in the meter latch cycle
     - ``meter_latch_read``
   * - a different result for every channel and beam meter
     - ``meter_channels``
   * - swap in the cycle a pass would start
     - ``meet_swap_in``, ``meet_swap_after``
   * - shadow write or COMMIT in the swap cycle and the cycle after
     - ``meet_swap_in``, ``meet_swap_after``
   * - ENABLE cleared in a pass start and one cycle before
     - ``meet_enable_clear``
   * - first beat in W + 15 and W + 16 of a line write
     - ``meet_frames``
   * - overrun and framing error in a pass start
     - ``meet_frames``
   * - pass start in the cycle of a group's last beat and one cycle after
     - ``meet_fifo``
   * - read in the cycle after a meter latch
     - ``meet_meter``
   * - STEER read during generation
     - ``meet_steer_read``
