Meter unit
==========

The meter unit (``enm_bf_meter``) forms the mean square of every channel and
every beam over a window of :math:`2^k` passes and latches the results with a
sequence count. The definitions are those of the interface specification,
sections "Arithmetic" and "Meter", and the latch is the METER_READY event of
section "Counters and interrupt".

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``ctrl``
     - ``enm_bf_ctrl_if.meter``
     - ``meter_k``, restart events, result select and value, sequence,
       ``ev_meter_ready``
   * - ``line_wr``
     - ``enm_bf_line_wr_if.monitor``
     - frames as the receiver writes them into the delay line
   * - ``pass``
     - ``enm_bf_pass_if.meter``
     - ``take``
   * - ``beam``
     - ``enm_bf_beam_if.monitor``
     - every beam sample of every pass

Datapath
--------

Every sample written into the line is stored in a pending register of its
channel (16 x 16 bits). The frame written last before a take is the pass's
frame. A frame that is written and never taken is overwritten by the next
one, and the next frame is always written complete before its take.

One squarer serves channels and beams. It is registered on its input, forms
the products of the sample with its low byte (zero-extended) and with its
high byte (signed) in the next cycle, and registers their sum as the square
(31 bits) in the cycle after. The square is added into one of 24 sums of 47
bits (index 0 to 15 for channels, 16 to 23 for beams) by one adder in the
following cycle. Channel :math:`c` of the taken frame enters the squarer in
:math:`P + 1 + c` and beam :math:`b` in :math:`P + 64b + 74`, the cycle of its
``beam.valid``. Every beam sample is counted, enabled or not and dropped or
not.

.. list-table:: Schedule of a pass started in cycle P
   :header-rows: 1

   * - Cycles
     - Step
   * - :math:`P`
     - take, clear of the sums at a window's first pass
   * - :math:`P + 1` to :math:`P + 16`
     - channels 0 to 15 into the squarer
   * - :math:`P + 4` to :math:`P + 19`
     - channel sums updated
   * - :math:`P + 64b + 74`
     - beam :math:`b` into the squarer
   * - :math:`P + 64b + 77`
     - beam :math:`b` sum updated, the last in :math:`P + 525`
   * - :math:`P + 526`
     - latch, when the pass is its window's last

The squarer is free for the channels because the next frame is written only
after the pass ends (from :math:`P + 512`) and the next take comes at
:math:`P + 528` at the earliest, after the last beam of the pass.
The last beam sum is updated one cycle before the latch, so the squarer
cannot take a further pipeline stage without moving the latch.

Window
------

A take opens a window when none is open or when a swap or an ENABLE rise
(``ev_commit_done`` or ``enable_rise``) has been seen since the previous take.
Opening clears the 24 sums, which discards a partial window, captures
``meter_k`` as the window's :math:`k` and sets the pass count to one. Any
other take increments the count. The take whose count reaches :math:`2^k`
marks the window's last pass. An event in the cycle of a take restarts the
window at the following take.

A 10-bit age counter runs from each take and stops at 526. In the cycle in
which it reaches 526 after a window's last take, ``ev_meter_ready`` is high,
the sums are latched, METER_SEQ advances by one and the window closes, so
the next take opens a new one. A swap or ENABLE rise between the last take
and the latch does not cancel the latch, because the window is already
complete.

Results
-------

The latch keeps bits 46:4 of each sum and the window's :math:`k`, because
:math:`k` is at least 4. ``ctrl.meter_value`` shifts the held value selected
by ``ctrl.meter_sel`` right by :math:`k - 4` and gives bits 30:0, which equals
the sum shifted right by :math:`k`. The value is combinational from the held
registers, so it changes from :math:`P + 527`. One shifter at the read
replaces 24 at the latch. A select of 24 to 31 reads zero.

.. list-table:: Widths
   :header-rows: 1

   * - Quantity
     - Bits
     - Largest value
   * - square
     - 31
     - :math:`2^{30}`
   * - sum
     - 47
     - :math:`2^{46}`, for :math:`k = 16`
   * - result
     - 31
     - :math:`2^{30}`
   * - METER_SEQ
     - 16
     - wraps

Reset
-----

Reset clears the sums, the held results, the sequence count, the window
state, the restart flag, the age counter and the squarer's valid flags. The
pending frame and the squarer's data registers are not cleared, because the
whole frame is written before any take reads it.

Assertions
----------

The bound checker ``enm_bf_meter_chk`` follows the windows from the unit's
inputs and checks the following:

* Takes are at least 528 cycles apart, no frame is written during a pass,
  and beam :math:`b` comes in :math:`P + 64b + 74`.
* ``meter_k`` is 4 to 16 at a window's first take.
* The pass count of an open window is 1 to :math:`2^k`, and no take comes
  between a window's last take and its latch.
* ``ev_meter_ready`` is high exactly in cycle :math:`P + 526` of a window's
  last take.
* METER_SEQ is zero after reset, advances by one in the cycle after each
  latch and is otherwise stable.
* A select of 24 to 31 reads zero.
