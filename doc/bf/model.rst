Array beamformer models
=======================

Expected values for every test of the beamformer come from a bit-exact model
written from the interface specification. The model has two layers: the
arithmetic of a pass (taps and beam samples) and a cycle-level model of the
flow (frames, passes, the output stream, registers, counters and the
interrupt). Targets that need statistics over many steerings or bursts are
measured with the same arithmetic, against a floating-point model of an ideal
true-time-delay beam and with a model of the acoustic field on the array. The
models are NumPy code in ``dv/bf/model``. They take the Farrow table from the
generated package ``rtl/bf/pkg/enm_bf_farrow_pkg.sv`` and share no other
number with the RTL.

Bit-exact arithmetic
--------------------

``bf_model.py`` follows section "Arithmetic" of the interface specification.

.. list-table::
   :header-rows: 1

   * - Entry point
     - Input and output
   * - ``farrow_table()``
     - the order, the fraction bits and the coefficient table (int64, 16 rows
       of order + 1), parsed from the package
   * - ``taps(delay, weight, on)``
     - the 16 taps of one pair (zeros when the channel is muted)
   * - ``tap_bank(delays, weights, chan_mask)``
     - the taps of a whole set, 8 x 16 x 16
   * - ``pass_beams(history, taps, delays)``
     - the 8 beam samples of one pass and their clip flags, from the line
       contents newest first (zero beyond the fill) and the integer delays
   * - ``beam_stream(x, taps, delays)``
     - one beam over a stream of frames, each frame's sample being the pass
       of that frame with the line holding every earlier frame

The parser fails with an exception when the package has no order, no fraction
width or a table of the wrong shape, so a changed generator cannot go
unnoticed. Sums are exact int64 values (below :math:`2^{39}` in magnitude).
With the committed table no tap saturates: the largest Horner result times the
largest weight rounds to 32,767 at most, so tap saturation is checked in the
unit tests with a substituted table.

Flow model
----------

``simulate(Stimulus) -> Outcome`` advances the block one cycle at a time from
cycle 0, the first cycle after the initial reset, to ``end - 1``. The
stimulus gives the ``s_arr`` beats by cycle, the APB accesses in order with
the earliest cycle of each setup phase, the stall intervals of
``m_beam_tready`` and the reset intervals. The outcome holds every accepted
``m_beam`` beat with its handshake cycle, the completion cycle, read data and
``pslverr`` of every access, every change of ``irq``, and a log of the
internal events used by reports and checks.

.. list-table:: Log of ``Outcome``
   :header-rows: 1

   * - Key
     - Entries
   * - ``takes``
     - (P, frame number) of every pass start
   * - ``drops``
     - P of every dropped group
   * - ``swaps``
     - S of every swap
   * - ``latches``
     - cycle of every meter latch (P + 526)
   * - ``overruns``, ``frame_errors``
     - event cycle e of every overrun and framing error
   * - ``clips``
     - (e, beam) of every counted clipped sample
   * - ``writes``
     - W of every write into the line, including an abandoned one
   * - ``aborted``
     - first cycle after a write abandoned by clearing ENABLE
   * - ``passes``
     - start, frame number, fill, the 8 beam samples, clip flags, beam
       mask, whether the group found a place and its mark

A frame number counts the complete frames (16 beats ending with TLAST while
ENABLE is set) since cycle 0, starting at 0. It is not cleared by a reset, so
a test can match a pass with the frame it took.

Each cycle is evaluated in this order, against the state at the start of the
cycle: the value of ``irq``, the register access that completes in the
cycle (a read returns the state of this cycle), the events decided by the
previous cycle's beat, the beat of the cycle, the swap or the pass start,
the start or end of a write into the line, the engine's results (FIFO entry
and clip of beam b in P + 64b + 74, the meter latch in P + 526), the
``m_beam`` handshake, the counters, causes and mark, and last the effect of
a write whose access phase is in the cycle. A cycle with ``rst_n`` low
accepts nothing and leaves every state at its reset value in the next cycle.
The beam samples of a pass are computed once at its start by
``pass_beams`` from the captured fill, line contents and committed set, and
a run of 300,000 cycles takes about a second.

APB sequencing is computed before the run, because it depends only on the
accesses and the resets. An access whose setup phase or any access cycle
falls in reset completes in the first cycle after that reset with read data
zero, ``pslverr`` low and no effect.

Choices where the specification is silent
-----------------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Choice in the model
   * - STEER write with no strobe set and no commit pending
     - succeeds and changes nothing
   * - events that set the mark
     - swap, setting ENABLE, overrun, framing error and dropped group; a
       clipped sample and a meter latch set only their counter or cause
   * - framing error or overrun decided by a beat in the cycle of the access
       phase that clears ENABLE
     - counted as usual, with its cause and mark, since the beat was
       accepted while ENABLE was set
   * - read data of an access answered with ``pslverr``
     - zero
   * - read of an unaligned address inside the STEER range
     - an error completed in its first access cycle, only aligned STEER reads
       having wait states
   * - STEER read data
     - the shadow entry in the completion cycle, which equals the entry at
       any cycle of the access because no write can intervene
   * - ``irq`` in the first cycle of a reset
     - keeps its value (it is a register reset synchronously), and is low from
       the next cycle
   * - fill
     - counted at the end of each complete write, saturating at 256, and
       restarted by the write that sets ENABLE
   * - a window's k
     - METER_WINDOW as read in the cycle of the window's first pass start
   * - meter restart
     - a flag set by a swap or by setting ENABLE and taken by the next pass
       start, which opens a new window with zero sums

Floating-point and field models
-------------------------------

``bf_float.py`` holds the ideal beam. ``fft_delay`` delays a periodic
sequence by any real number of samples in the frequency domain, which is the
exact delay of its band-limited interpolation, and ``sinc_delay`` does the
same for a finite sequence with a Kaiser-windowed sinc of 2,049 taps.
``ideal_beam`` delays each channel by :math:`7 + d/256` samples and weights
it by :math:`w / 2^{15}`. ``float_taps`` and ``float_beam`` evaluate the
Farrow table in double precision with no rounding, so the difference between
the float and bit-exact beams is the rounding of taps and output, and the
difference between the float and ideal beams is the filter and polynomial
error.

``bf_field.py`` models the array: 16 elements spaced 2.34 cm, sound at
1,500 m/s, 96 kHz. ``band_signal`` draws periodic Gaussian signals with a
flat spectrum over 16 to 32 kHz, ``plane_wave`` delays one signal to every
element exactly, ``field`` adds several plane waves and independent in-band
noise per element at a given SNR, zeroes dead elements and quantizes to 16
bits. ``steering`` converts a bearing to STEER delays in 1/256 sample (the
smallest delay being zero) and Q1.15 weights. A bearing is measured from
broadside. Levels in dBFS are rms values relative to a full-scale sine
(rms 23,170).

Targets
-------

``make test-bf-models`` runs the unit tests of the models (pytest, a few
seconds). They check the parser, hand-worked tap sets, passes and beams, and
flow cases worked out by hand from the cycle rules of the specification:
beam timing with the line free, alignment, overrun at the first beat, early
and missing TLAST, a drop with a stalled sink and the mark on the next
group, a swap held by a running pass and a swap in the cycle of a pass
start, refused writes, the three access cycles of a STEER read, the table of
a clear meeting an event, ``irq``, an access across reset, reset in mid-run
and a meter latch.

``make bf-targets`` (outside CI) measures the model targets and writes
``bf_targets.json`` and ``bf_targets.txt`` into its build folder.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measurement
   * - fidelity of a beam steered on its signal
     - error 60 dB below the signal, worst of 1,000 steerings
     - one band-limited signal at -20 dBFS on every channel, advanced by
       that channel's delay; delays uniform on the 1/256 grid over 0 to 192
       samples, positive weights summing to 1 in Q1.15; periodic frames of
       4,096 samples, the bit-exact beam of the second period against the
       ideal beam of the same 16-bit input
   * - fidelity with independent channels
     - reported only
     - independent signals at -20 dBFS, weights 1/16, 200 steerings
   * - array gain
     - at least 11.8 dB at every bearing
     - 25 bearings over +-60 degrees, uniform weights, one plane wave and
       independent in-band noise at 0 dB SNR per element; the beam's signal
       is its projection on the ideally delayed signal and the rest is noise
   * - bursts synced on the steered beam
     - 99% of 2,000 bursts
     - the front end's default format from a bearing uniform in +-60
       degrees, a Doppler scale uniform in +-4e-3, white noise at -21 dB
       in-band SNR on every element (element rms 6,144), the bit-exact beam
       steered to the true bearing fed to the front end's bit-exact model; a
       burst is synced when a record of format class 0 places every data
       sample within 8 samples of the truth

Each figure is printed with its limit and PASS or FAIL, and the script exits
with an error when a limit is missed or a beam sample clips in the fidelity
or gain runs. ``--only`` selects runs and ``--bursts`` sets a smaller burst
count, which is then reported as a failure of that target.
