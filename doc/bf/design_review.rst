Array beamformer design review
==============================

The plan of the beamformer was reviewed before design work by two reviewers
who had only the requirements and the plan, one looking for failures in
ordinary operation and against the budgets, the other at limits, errors, reset
and mode changes (rows BR-1 to BR-10). Rows BR-11 on were found while the
block's bound checkers were written against the interface specification. Each
row is a case that failed on the plan, with its fix and what covers it at this
revision. Test names refer to the beamformer's top-level list (``make
test-bf``), and every test of that list runs the bound checkers
``enm_bf_top_chk`` and ``enm_bf_flow_chk``.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - BR-1
     - (a) ENABLE set, COMMIT at cycle 0, generation ending near 12,300,
       a pass running from 12,000 to 12,530 and ENABLE cleared at 12,100.
       Under a rule that swapped at once while disabled, the swap fell at
       beam 4 of the running pass, so beams 4 to 7 used the new set, and a
       second COMMIT was then accepted while the draining pass still read
       the bank being generated. (b) COMMIT while disabled and ENABLE set
       before generation ends also put the swap inside a pass.
     - high
     - One swap rule in every mode: generation done and no pass running. A
       pass that would start in the swap's cycle starts after it, and the
       commit stays pending through the swap.
     - ``br1_disable_at_swap``, ``br1_enable_before_swap``; the flow
       checker's bank ownership and swap timing rules in every test. Formal
       proofs of bank ownership and of the swap between passes: not yet
       covered
   * - BR-2
     - A complete frame is written into the line and ENABLE is cleared
       before its pass. If frames were taken when they completed, this frame
       gave neither a group nor a DROP count.
     - medium
     - A frame is taken (numbered, given a FIFO place or dropped) when its
       pass starts. Frames discarded when ENABLE is cleared were never taken.
     - ``br2_disable_before_pass``; the flow checker's exactly-once rules in
       every test
   * - BR-3
     - A pass starts with a fill of 256, ENABLE is cleared 100 cycles later
       and set again 2 cycles after that. The fill restarted under the
       running pass, so beams 2 to 7 of its group read zeros and left
       unmarked.
     - medium
     - A pass uses the fill, tap bank and beam mask captured at its take.
       The meter restart and the mark apply from the first pass after
       ENABLE is set.
     - ``br3_toggle_in_pass``
   * - BR-4
     - Frames every 300 cycles against passes of about 530. A frame whose
       first ten beats found no free buffer completed after a buffer freed at
       beat 11 and was taken with stale channels 0 to 9.
     - medium
     - The overrun decision is made at a frame's first beat. A frame that
       finds no free buffer is discarded through its TLAST and counted.
     - ``br4_overrun``
   * - BR-5
     - ``m_beam`` stalled with the FIFO full and a swap before pass
       :math:`k`, whose group would carry the new-set mark but is dropped.
       Group :math:`k + 1` left unmarked, so the sink saw the steering change
       without a mark. Drops and overruns were never marked.
     - medium
     - TUSER is a sticky discontinuity mark set by a swap, setting ENABLE,
       an overrun, a framing error or a dropped group, and carried on every
       beat of the next group that finds a FIFO place.
     - ``br5_swap_fifo_full``, ``br5_marks``
   * - BR-6
     - An early TLAST, or one on the first beat, under a rule that discarded
       through the next TLAST also threw away the following good frame
       without counting it.
     - low
     - An early TLAST ends the bad frame and the next beat starts a frame.
       Only a missing TLAST discards through the next TLAST.
     - ``br6_framing``
   * - BR-7
     - The channel meter counted beats as they arrived, so after a restart
       its window and the beam meter's covered different frames.
     - low
     - Both meters take the frames whose passes run.
     - ``br7_meter``
   * - BR-8
     - Independent signals on the channels with weights of 1/16. Tap
       rounding gave -65 dB and output rounding -66 dB, -62.5 dB together.
       Weights uniform in :math:`\pm 1/16` gave -57.7 dB and weights of 1/64
       gave -50.6 dB, so a 60 dB target stated for every weight failed for
       weights it allowed.
     - high
     - The target is stated for a beam steered on its signal (one signal at
       -20 dBFS on every channel, positive weights summing to 1), where tap
       rounding is near -77 dB. The microarchitecture gives the rounding
       budget and the independent-signal figure beside it.
     - ``scripts/bf_rounding.py``: steered -77.0 dB tap and -78.1 dB output
       rounding, independent with weights 1/16 -64.8 dB and -66.0 dB. The
       fidelity run of ``make bf-targets``: worst -70.4 dB over 1,000
       steerings on the signal (limit -60 dB), -61.4 dB for independent
       signals with weights of 1/16
   * - BR-9
     - A real delay placed on the 1/256-sample grid is off by up to 1/512
       sample, about -54 dB averaged over the band, so a target drawn on
       continuous delays could not reach 60 dB.
     - medium
     - The target's delays are on the register grid, and the grid's own
       error and its negligible effect on the beam pattern are stated.
     - fidelity run of ``make bf-targets``, with every delay on the grid
   * - BR-10
     - The plan quoted -88 dB for a fifth-order polynomial, whose worst
       fraction gives -79 to -84 dB. With one tap at a time on a multiplier
       registered at both ends, each Horner step waited two cycles, so a
       commit took at least 24,576 cycles against 16,384.
     - low
     - The design script reports worst-fraction figures and chooses the
       order (six, -96.6 dB at the worst fraction). The generator
       interleaves the 16 taps of a pair, 112 cycles a pair and 14,336 in
       all.
     - ``targets`` (commit time); ``make bf-tables-report``
   * - BR-11
     - The specification requires ``m_beam_tvalid`` low in reset. With a
       synchronous reset a registered valid takes its reset value only at
       the first reset edge, so in the first cycle of a reset asserted while
       a beat waits, or at power-up, valid can still be high. A first run of
       the bound checkers against the RTL failed on exactly this at
       power-up.
     - low
     - The output unit gates valid with ``rst_n``, as the block does for
       ``s_arr_tready`` and ``pready``, so valid is low in every cycle of
       reset.
     - ``reset_group``; the top checker's reset rule in every test
   * - BR-12
     - A swap may fall in :math:`P + 512`, while beams 6 and 7 of the pass
       are still in the engine's pipeline (busy to :math:`P + 522`). A
       unit that took the beam mask from the live committed set for TLAST,
       for the FIFO entry or for counting CLIPS of enabled beams would, when
       the new set changes the mask, drop or add beam 7 of that group and
       misplace its TLAST. The specification says only that a pass captures
       the mask at its take.
     - medium
     - Every use of the mask for a pass's beams takes the mask carried on
       the pass interface, captured at the take and held to the end of the
       pass. The interface specification states that CLIPS counts the beams
       enabled in that mask.
     - group rules of both checkers against the mask taken at the pass
       start, in every test. A directed swap in exactly :math:`P + 512` with
       a mask change: not yet covered
   * - BR-13
     - A STEER read waits two cycles, but the specification does not say
       whether an unaligned address inside the steering table's range
       (0x400 to 0x5FF) is a STEER read, which waits, or an unaligned
       access, which completes at once with ``pslverr``.
     - low
     - The interface specification states that an unaligned address in the
       STEER range is refused in the first access cycle.
     - ``refused_writes`` (a write and a read at 0x402); the top checker's
       wait-state rule in every test
