Array beamformer interface specification
=========================================

The array beamformer takes up to 16 channels of real passband samples from a
hydrophone array at 96 kHz and forms up to 8 beams at once, each steered by
software to one bearing by true time delay. Every beam is a real 16-bit stream
at the frame rate, in the format of the Doppler front end's converter input,
so a beam can feed a front end directly. The block runs on one clock (``clk``,
96 MHz) with one synchronous active-low reset (``rst_n``) and needs no other
block. The arithmetic is defined bit for bit in section "Arithmetic", and the
unit structure and cycle budget in the microarchitecture document.

Cycles are numbered at the block's clock. A transfer, an access phase or an
event "in cycle :math:`t`" is sampled at the rising edge that ends cycle
:math:`t`, and a state it changes reads its new value from cycle
:math:`t + 1`.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_arr_tvalid``
     - in
     - 1
     - converter beat valid
   * - ``s_arr_tready``
     - out
     - 1
     - high whenever the block is out of reset
   * - ``s_arr_tdata``
     - in
     - 16
     - real passband sample of one channel, two's complement
   * - ``s_arr_tlast``
     - in
     - 1
     - last beat of a frame (channel 15)
   * - ``m_beam_tvalid``
     - out
     - 1
     - beam sample valid
   * - ``m_beam_tready``
     - in
     - 1
     - sink ready
   * - ``m_beam_tdata``
     - out
     - 16
     - beam sample, two's complement
   * - ``m_beam_tdest``
     - out
     - 3
     - beam index
   * - ``m_beam_tuser``
     - out
     - 1
     - discontinuity mark, on every beat of a marked group
   * - ``m_beam_tlast``
     - out
     - 1
     - last enabled beam of a group
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - byte strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pready``
     - out
     - 1
     - low in reset and in the wait states of a steering table read
   * - ``pslverr``
     - out
     - 1
     - error response
   * - ``irq``
     - out
     - 1
     - interrupt, the OR of IRQ_STATUS AND IRQ_ENABLE, registered

Array stream (s_arr)
--------------------

A frame is 16 beats, the samples of channels 0 to 15 taken at one instant,
channel 0 first and ``s_arr_tlast`` on channel 15. ``s_arr_tready`` is high in
every cycle out of reset, because a converter cannot wait, and low in reset.
The block is built for a frame every 960 cycles or more. Beats of a frame may
come in consecutive cycles or spread out, and nothing but the overrun rule
below limits their spacing.

Frames are received only while ENABLE is set. A beat accepted while ENABLE is
clear is discarded without effect. When ENABLE is set by a write whose access
phase is in cycle :math:`w`, the beats from cycle :math:`w + 1` are discarded
up to and including the first beat with ``s_arr_tlast`` (alignment), without
counting, and the beat after it is the first beat of a frame.

The receiver has two frame buffers. A buffer holds a frame from the cycle of
its first beat through the last cycle in which the frame is written into the
delay line (section "Pass schedule"), or through the beat that ends the frame
with a framing error. A frame whose first beat arrives in a cycle in which both
buffers hold frames is an overrun: it and every beat through the next beat
with ``s_arr_tlast`` are discarded, OVERRUN is counted once and no framing check
is made on it.

.. list-table:: Framing
   :header-rows: 1

   * - Case
     - Outcome
   * - ``s_arr_tlast`` on beat 16 of a frame
     - the frame is complete
   * - ``s_arr_tlast`` on beat 1 to 15 of a frame
     - the frame is discarded and counted in FRAME_ERR, and the next beat
       is the first beat of a frame
   * - beat 16 without ``s_arr_tlast``
     - the frame is discarded and counted in FRAME_ERR once, the beats
       after it through the next beat with ``s_arr_tlast`` are discarded
       without counting, and the beat after that is the first beat of a frame
   * - first beat while both buffers hold frames
     - overrun, as above

Output stream (m_beam)
----------------------

Every frame taken by a pass (section "Pass schedule") gives one group on
``m_beam`` or one count in DROPS. A group is one beat for each beam enabled
in the beam mask of the pass, in beam order, with the beam index in
``m_beam_tdest`` and ``m_beam_tlast`` on the last. Groups leave in the order in
which their frames were taken, so each beam, demultiplexed by ``m_beam_tdest``,
is one sample stream at the frame rate in which a dropped group or a skipped
frame is a missing sample. ``m_beam_tvalid`` follows the AXI4-Stream rules:
once high it stays high with stable data until accepted.

``m_beam_tuser`` is a discontinuity mark. A sticky mark is set by each of these
events: a swap of the steering set, setting ENABLE, an overrun, a framing
error and a dropped group. A pass that finds room for its group gives the group
the mark as it reads in the cycle of the pass start and clears it, and every
beat of that group carries the mark. An event in the cycle of the pass start
marks the next group that finds room. So each beam's stream carries the mark
on its first sample after any gap, steering change or restart.

The output FIFO holds up to four groups. A group holds its place from its
pass start through the cycle in which its last beat is accepted. A pass that
starts while four groups hold places drops its group: the pass still runs and
the meter still counts it, but none of its beats enter the FIFO. Beam
:math:`b` of a pass that starts in cycle :math:`P` enters the FIFO in cycle
:math:`P + 64b + 74` when it is enabled and its group has a place. A beat is
valid on ``m_beam`` from the cycle after it enters, once every earlier beat
has been accepted, so with ``m_beam_tready`` high the beam :math:`b` beat of
that pass is accepted in cycle :math:`P + 64b + 75`.

Pass schedule
-------------

A complete frame is written into the delay line in 16 consecutive cycles
:math:`W` to :math:`W + 15`, channel :math:`c` in cycle :math:`W + c`. The
receiver starts the write of its oldest complete frame in the first cycle
:math:`W` that is at least one cycle after the frame's last beat and in
which ENABLE is set, no pass is running and no frame written earlier is
waiting for its pass. The frame then waits for its pass from cycle
:math:`W + 16`.

A pass starts in cycle :math:`P`, the first cycle in which a frame waits,
ENABLE is set, no pass is running and no swap takes place. The pass takes the
frame in that cycle: it captures the frame's index in the delay line, the fill,
the active steering set and the beam mask of that set, and reserves a place for
the group in the output FIFO or drops it. A pass is running in cycles
:math:`P` to :math:`P + 511` and is busy, for STATUS, in cycles :math:`P` to
:math:`P + 522`. With the line free, a frame whose last beat is accepted in
cycle :math:`a` is written from :math:`a + 1`, its pass starts in
:math:`a + 17`, and its last beam enters the FIFO in :math:`a + 539`.

When ENABLE is cleared by a write whose access phase is in cycle :math:`w`,
from cycle :math:`w + 1` the frame buffers and any partial frame are emptied
and a write into the line in progress is abandoned, all without counting, and
a frame waiting for its pass is discarded. None of these frames was taken. A
pass running or busy in cycle :math:`w + 1` finishes with what it captured,
and its group is output or was dropped by the rules above.

When ENABLE is set by a write in cycle :math:`w`, the fill restarts at zero
from cycle :math:`w + 1`, frames are aligned as in section "Array stream", the
mark is set, and the meter window restarts at the first pass after it. A pass
still busy from before is unaffected. A CTRL write that leaves ENABLE set
changes nothing.

Steering
--------

Software writes a shadow steering set: a delay and a weight for each pair of a
beam and a channel (STEER), the beam mask and the channel mask. The beams use
the committed set only. A write of one to COMMIT in cycle :math:`c` makes the
commit pending from cycle :math:`c + 1`. The block then generates the taps of
every pair from the shadow set (section "Arithmetic") and is done in cycle
:math:`c + 14400`. The swap to the new set takes place in the first cycle
:math:`S \geq c + 14400` in which no pass that started before :math:`S` is
running, and a pass that would
start in cycle :math:`S` starts in :math:`S + 1` instead. The commit is
pending through cycle :math:`S`. The first pass that uses the new set is the
first pass that starts after :math:`S`, and its group carries the mark. The
swap takes place in the same way whether ENABLE is set or not.

Generation reads the shadow set while the commit is pending, and every write
with a strobe set to STEER, BEAM_MASK or CHAN_MASK, and every COMMIT write of a
one, whose access phase is in a cycle in which the commit is pending is refused
with ``pslverr`` and has no effect.

Registers
---------

The registers are 32 bits wide at word addresses. An access completes in its
first access cycle (``pready`` high), except a read of STEER, which completes
in its third access cycle, with ``pready`` low in the first two. An unaligned
address in the STEER range is refused in the first access cycle. ``pstrb`` is
honoured per byte on writable registers, and a value is checked after the
strobes are applied, so a write with no strobe set to a writable register
changes nothing and succeeds, also where the value or a pending commit would
refuse it. A write to a read-only register is refused whatever its strobes. A
STEER write with some but not all strobes set is refused. On
COMMIT, IRQ_STATUS and COUNTER_CLEAR a byte without its strobe counts as zero.
An access to an unmapped or unaligned address, a write to a read-only
register, or a refused write completes with ``pslverr`` high and changes
nothing. Bits outside a register's fields read zero and are ignored on write.
``pprot`` is ignored. A write takes effect in the cycle after its access phase.
The block decodes an access in its setup phase, so ``paddr``, ``pwrite``,
``pwdata`` and ``pstrb`` must stay stable from the setup phase to the end of
the access, as APB4 requires.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - VERSION
     - RO
     - 0x00000100
     - major version in 31:16, minor in 15:0
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE
   * - 0x008
     - COMMIT
     - WO
     -
     - bit 0, a one requests a commit. Reads return zero.
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 commit pending, bit 1 a committed set is valid (a swap has
       taken place since reset), bit 2 draining (ENABLE clear and a pass
       busy)
   * - 0x010
     - BEAM_MASK
     - RW
     - 0xFF
     - bits 7:0, shadow beam mask, a one enables the beam
   * - 0x014
     - CHAN_MASK
     - RW
     - 0xFFFF
     - bits 15:0, shadow channel mask, a zero mutes the channel in every
       beam
   * - 0x018
     - METER_WINDOW
     - RW
     - 10
     - bits 4:0, :math:`k`, a window of :math:`2^k` passes, 4 to 16
   * - 0x01C
     - METER_SEQ
     - RO
     - 0
     - bits 15:0, windows latched since reset, wrapping
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 0
     - causes: bit 0 OVERRUN, bit 1 FRAME_ERR, bit 2 DROP, bit 3 CLIP, bit 4
       COMMIT_DONE, bit 5 METER_READY
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - bits 5:0, one per cause
   * - 0x028
     - COUNTER_CLEAR
     - WO
     -
     - bits 3:0, a one clears the counter of that index. Reads return zero.
   * - 0x030
     - OVERRUNS
     - RO
     - 0
     - counter 0, frames discarded by overrun
   * - 0x034
     - FRAME_ERRS
     - RO
     - 0
     - counter 1, frames discarded by a framing error
   * - 0x038
     - DROPS
     - RO
     - 0
     - counter 2, groups dropped
   * - 0x03C
     - CLIPS
     - RO
     - 0
     - counter 3, saturated samples of enabled beams
   * - 0x100 + 4c
     - METER_CHAN[c]
     - RO
     - 0
     - bits 30:0, mean square of channel :math:`c` over the last window
   * - 0x140 + 4b
     - METER_BEAM[b]
     - RO
     - 0
     - bits 30:0, mean square of beam :math:`b` over the last window
   * - 0x400 + 4(16b + c)
     - STEER[b][c]
     - RW
     - 0x08000000
     - bits 15:0 delay of channel :math:`c` in beam :math:`b` in units of
       1/256 sample, 0 to 49,152 (192 samples), bits 31:16 weight, Q1.15

Refused writes, answered with ``pslverr``:

.. list-table::
   :header-rows: 1

   * - Write
     - Refused when
   * - CTRL setting ENABLE (from clear)
     - STATUS bit 1 is clear
   * - COMMIT of a one, or STEER, BEAM_MASK or CHAN_MASK with a strobe set
     - a commit is pending in the cycle of the access phase
   * - STEER
     - the delay is above 49,152, or some but not all strobes are set
   * - BEAM_MASK
     - the value is zero
   * - METER_WINDOW
     - the value is below 4 or above 16

A COMMIT write of zero, or with ``pstrb[0]`` clear, does nothing and
succeeds. A CTRL write that leaves ENABLE set, or clears it, is never
refused.

Arithmetic
----------

Each steering entry holds a delay :math:`d` (0 to 49,152) and a weight
:math:`w` (Q1.15). The integer delay is :math:`m = \lfloor d / 256 \rfloor`
and the fraction :math:`f = d \bmod 256`, so :math:`\mu = f / 256`. Beam
:math:`b` at frame :math:`n` is

.. math::

   y_b[n] = \sum_{c=0}^{15} \sum_{j=0}^{15} t_{b,c,j}\, x_c[n - m_{b,c} - j]

where :math:`x_c[i]` is the sample of channel :math:`c` in the frame with
index :math:`i`, and :math:`t_{b,c,j}` are the taps. The pass of frame
:math:`n` captures the fill :math:`F`, the number of frames written into the
line since ENABLE was last set, counting frame :math:`n`, at most 256, and
:math:`x_c[n - a]` is zero for :math:`a \geq F`. A tap set approximates a delay of :math:`7 + \mu` samples with
gain :math:`w`, so a beam delays channel :math:`c` by
:math:`m + \mu + 7` samples in all. The bulk delay of 7 samples is common to
every channel and beam.

Taps. The Farrow table (the generated constant table ``Coef``, of
:math:`P + 1 = 7` signed 24-bit coefficients per tap with :math:`F = 22`
fraction bits) gives tap :math:`j` of a pair by Horner's rule on integers:

.. math::

   a &\leftarrow C_{j,P} \\
   a &\leftarrow C_{j,p} + \lfloor (a f + 128) / 256 \rfloor
       \quad \text{for } p = P-1, \dots, 0 \\
   t_{b,c,j} &= \operatorname{sat}_{16}\left( \lfloor (a w + 2^{F-1}) / 2^{F} \rfloor \right)

The floor is an arithmetic right shift of the two's complement value. Every
intermediate :math:`a` fits in 24 bits for every :math:`f` (checked by the
design script). :math:`\operatorname{sat}_{16}` limits to -32,768 and
32,767. A channel muted in the committed channel mask has every tap zero in
every beam.

Beams. Each product :math:`t x` is exact (32 bits) and the sum of the 256
products of a beam is exact (40 bits). The beam sample is

.. math::

   y = \operatorname{sat}_{16}\left( \lfloor (s + 2^{14}) / 2^{15} \right\rfloor)

and a sample that saturates is clipped. CLIPS counts a clipped sample of a
beam enabled in the mask that its pass captured, whether its group is output
or dropped.

Meter. A window of :math:`2^k` passes sums, for every channel, the square of
the channel's sample in each pass's own frame and, for every beam, enabled or
not, the square of each beam sample :math:`y` of the pass, including those of
a dropped group. At the window's end each sum is divided by :math:`2^k`
(rounded down) and latched into METER_CHAN and METER_BEAM, and METER_SEQ
advances.

Meter
-----

A window starts at a pass start and ends with the :math:`2^k`-th pass from
it, where :math:`k` is METER_WINDOW as read at the window's first pass. The
latch takes place in cycle :math:`P + 526` of the window's last pass
:math:`P`, so the new results and METER_SEQ read from :math:`P + 527`, and the
next pass starts a new window. The window restarts, discarding its partial
sums, at the first pass after a swap and at the first pass after ENABLE is
set. A read whose access phase is in the latch cycle returns the old value.
Software that reads several results can check that METER_SEQ is the same
before and after.

Counters and interrupt
----------------------

The four counters are 16 bits wide and saturate at 0xFFFF. Each counts the
events listed below, and the interrupt cause of the same name (OVERRUN for
OVERRUNS and so on) is set by every event that the counter counts. The
COMMIT_DONE cause is set by a swap, and METER_READY by a latch. A counter is
cleared by a COUNTER_CLEAR write of a one to its bit, and a cause by an
IRQ_STATUS write of a one to its bit.

Each event has an event cycle :math:`e`. The counter and the cause change in
cycle :math:`e + 1`, the first cycle in which a read returns the new values.
``irq`` is driven by a register and equals, in every cycle, the OR of
IRQ_STATUS AND IRQ_ENABLE as a read in the same cycle returns them.

.. list-table:: Events
   :header-rows: 1

   * - Event
     - Event cycle :math:`e`
   * - overrun
     - the cycle after the discarded frame's first beat
   * - framing error
     - the cycle after the beat with the early ``s_arr_tlast``, or after beat
       16 without it
   * - dropped group
     - :math:`P`, the pass start
   * - clipped sample of beam :math:`b`
     - :math:`P + 64b + 74`
   * - swap (COMMIT_DONE)
     - :math:`S`
   * - latch (METER_READY)
     - :math:`P + 526` of the window's last pass

The overrun, framing error, dropped group and swap events also set the mark,
from cycle :math:`e + 1`, and so does setting ENABLE, from cycle
:math:`w + 1`. A clip and a latch do not set it.

A clear acts in the cycle after its access phase, like every write, and meets
an event of the same counter or cause as follows.

.. list-table::
   :header-rows: 1

   * - Access phase of the clear
     - Counter (COUNTER_CLEAR)
     - Cause (IRQ_STATUS)
   * - cycle :math:`t` before :math:`e`
     - zero from :math:`t + 1`, the event counted from :math:`e + 1`
     - clear from :math:`t + 1`, set again from :math:`e + 1`
   * - cycle :math:`e`
     - zero from :math:`e + 1`, the event is not counted
     - set from :math:`e + 1`, the event is not lost
   * - cycle :math:`t` after :math:`e`
     - the event counted in :math:`e + 1`, zero from :math:`t + 1`
     - set in :math:`e + 1`, clear from :math:`t + 1`

Reads and writes of IRQ_STATUS, IRQ_ENABLE and COUNTER_CLEAR never move an
event, so a test can find the event cycle of an enabled cause as the cycle
before ``irq`` rises.

Requests that meet
------------------

Every register is read by the event that uses it in the cycle of that event,
and a write acts from the cycle after its access phase. Where two requests
meet on one register or resource in one cycle, the outcome is as follows.

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - the swap and a pass that could start
     - the swap takes place and the pass starts in the next cycle
   * - a COMMIT write of a one, or a write with a strobe set to STEER,
       BEAM_MASK or CHAN_MASK, whose access phase is in the swap cycle
       :math:`S`
     - refused, because the commit is pending through :math:`S`. The same
       write in :math:`S + 1` is accepted
   * - a write that clears ENABLE with its access phase in the cycle of a pass
       start
     - the pass starts, runs to its end and its group is output or dropped.
       From the next cycle the frame buffers are emptied
   * - a write that sets ENABLE and a pass start
     - cannot meet: no frame waits while ENABLE is clear
   * - a STEER read while the commit is pending
     - answered in its third access cycle with the shadow entry, and the
       generation keeps its cycles
   * - a frame's first beat in the last cycle :math:`W + 15` of the line write
       that frees a buffer
     - the buffer still holds its frame, so the first beat finds both buffers
       holding frames if the other one does
   * - a pass start in the cycle in which a group's last beat is accepted
     - the group still holds its place for that pass start
   * - an overrun, framing error or dropped group in the cycle of a pass start
     - the mark goes to the next group that finds a place
   * - the meter latch and a pass start
     - cannot meet: the latch is in :math:`P + 526` and the next pass starts
       in :math:`P + 528` at the earliest
   * - a read of a meter result or METER_SEQ in the latch cycle
     - returns the value before the latch
   * - a counter clear or a cause clear and an event of that counter or cause
     - as given in section "Counters and interrupt"
   * - an APB access and a reset
     - as given in section "Reset"

Errors and corner cases
-----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - first beat of a frame while both frame buffers hold frames
     - frame discarded through its TLAST, OVERRUN counted, cause, mark
   * - TLAST on beat 1 to 15
     - frame discarded, FRAME_ERR counted, cause, mark, next beat starts a
       frame
   * - beat 16 without TLAST
     - frame discarded, FRAME_ERR counted once, cause, mark, beats through
       the next TLAST discarded
   * - pass start with four groups in the output FIFO
     - group dropped, DROPS counted, cause, mark, the pass still runs
   * - beam sum outside 16 bits
     - saturated, CLIPS counted for an enabled beam, cause
   * - write refused (section "Registers")
     - ``pslverr``, no effect
   * - commit while ENABLE is clear
     - generated and swapped by the same rule
   * - ENABLE cleared
     - the busy pass finishes, buffered and waiting frames discarded
       uncounted, a pending commit continues
   * - ENABLE set while a pass is still busy
     - the fill restarts at zero, the mark is set, the meter window restarts
       at the first pass after it, the busy pass is unaffected
   * - ENABLE cleared and set again within a pass
     - the pass keeps the fill, set and mask it captured

Reset
-----

Reset returns every register to its reset value, clears the counters, the
causes, the mark, the frame buffers, the fill, the output FIFO, the meter
sums and results, and ends any pass and any generation. No committed set is
valid after reset, so ENABLE cannot be set before a commit has swapped. The
shadow table resets to delay 0 and weight 1/16 (0x0800) in every entry, and
both masks to all ones. Neither the delay line nor the tap banks are cleared:
the fill bounds what the engine uses, and the tap banks are read only after a
swap. ``s_arr_tready`` and ``m_beam_tvalid`` are low in reset, and in the first
cycle after reset a beat is accepted (and discarded, ENABLE being clear).

``pready`` is low in reset, so no APB access completes in reset and an access
in progress waits for the first cycle after it. An access phase counts only
when the cycle before it was its setup phase and out of reset. An access whose
setup phase fell in reset, or whose access phase had begun when reset was
asserted, therefore completes in the first cycle after reset with ``pready``
high and ``pslverr`` low, reads zero and changes nothing. An access whose
setup phase is in the first cycle after reset is a normal access.
