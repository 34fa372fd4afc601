Array receiver
==============

The array receiver (``enm_bf_in``) takes the time-division beats of the array
stream, checks the framing, holds up to two frames in flop buffers of 16 x 16
bits and writes each complete frame into the delay line in 16 consecutive
cycles. It also tells the engine when a written frame waits for its pass.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``s_arr_tvalid``, ``s_arr_tdata``, ``s_arr_tlast``
     - flat inputs
     - array stream beats
   * - ``s_arr_tready``
     - flat output
     - equal to ``rst_n``
   * - ``ctrl``
     - ``enm_bf_ctrl_if.in``
     - ``enable`` and ``enable_rise`` in, ``ev_overrun`` and ``ev_frame_err``
       out
   * - ``line_wr``
     - ``enm_bf_line_wr_if.source``
     - frame writes into the delay line
   * - ``pass``
     - ``enm_bf_pass_if.in``
     - ``ready`` out, ``take`` and ``running`` in

``s_arr_tready`` is the reset input itself, so a beat is accepted in the first
cycle after reset. Beats in a cycle with ``enable`` low are discarded.

Framing
-------

The receiver keeps a beat count of the frame being received and a skip flag.
While the skip flag is set, beats are discarded without a check, and the flag
clears with the first beat that carries ``s_arr_tlast``. ``enable_rise`` sets
the skip flag for alignment, and a beat in the cycle of ``enable_rise`` is
already part of the alignment.

A first beat claims a free buffer. When both buffers hold frames it is an
overrun, and the skip flag is set unless the beat carries ``s_arr_tlast``.
Beats of a claimed frame are stored at their beat count.

.. list-table:: Beat outcomes
   :header-rows: 1

   * - Beat
     - Outcome
   * - beat 16 with ``s_arr_tlast``
     - the frame is complete and waits for its line write
   * - beat 1 to 15 with ``s_arr_tlast``
     - framing error, the buffer is released and the next beat is a first
       beat
   * - beat 16 without ``s_arr_tlast``
     - framing error, the buffer is released and the skip flag is set
   * - first beat with both buffers held
     - overrun

``ev_overrun`` and ``ev_frame_err`` are registered, so each is high for one
cycle in the cycle after the beat that decides it. Two events of one kind can
fall in consecutive cycles, for example two one-beat frames in a row.

Buffers
-------

Complete frames are kept in arrival order. A count of complete frames (0 to 2)
and a head pointer select the buffer of the oldest, and a new frame claims the
buffer after them. A complete frame keeps its buffer through the last cycle of
its line write, and a frame with a framing error keeps it through the beat
that ends it. A first beat in the last cycle of a line write, with the other
buffer holding a complete frame, is therefore an overrun, and one cycle later
it is not.

Line write
----------

A line write of the head frame starts in cycle :math:`W` when ``enable`` is
high, at least one frame is complete, no write is in progress, no written
frame waits and ``pass.running`` is low. A frame completed by a beat in cycle
:math:`a` can start in :math:`a + 1` at the earliest. Channel :math:`c` is
presented in cycle :math:`W + c`, and ``line_wr.last`` marks channel 15.
``line_wr.valid`` in cycle :math:`W` is decoded from that cycle's
``pass.running`` and ``enable``, so the first write is not delayed by a
register. The sample is read from the head buffer through a multiplexer of the
buffer flops.

The internal ready register is set at the end of cycle :math:`W + 15`, so
``pass.ready`` is high from :math:`W + 16`, and it clears after the cycle in
which ``pass.take`` is high. A frame written in :math:`W` to :math:`W + 15` can
thus be taken in :math:`W + 16`, and with the line free a frame whose last
beat is in cycle :math:`a` is taken in :math:`a + 17`. No further write
starts while a frame waits or a pass runs.

Disable
-------

In every cycle with ``enable`` low, ``line_wr.valid`` and ``pass.ready`` are
low, and at the end of the cycle the buffers, the partial frame, the skip
flag, a line write in progress and the waiting frame are cleared. Nothing is
counted. ``pass.ready`` is the ready register gated with ``enable``, so a
waiting frame is withdrawn in the first cycle with ``enable`` low. An
abandoned line write never raises ``line_wr.last``.

Reset
-----

Reset clears the skip flag, the beat count, the frame count, the head pointer,
the line write state, the ready register and both event registers. The buffer
contents are not cleared.

Assertions
----------

The bound checker ``enm_bf_in_chk`` checks the following:

* ``s_arr_tready`` equals ``rst_n`` in every cycle.
* ``enable_rise`` comes only with ``enable`` high, and no beat is stored and
  no overrun is decided in its cycle.
* Nothing is stored, overrun or written while ``enable`` is low.
* Complete frames plus the frame being received never exceed two, a buffer is
  claimed only when one is free, and an overrun only when both are held.
* Each event follows a beat accepted with ``enable`` high, and the two events
  never coincide.
* A line write starts at channel 0, steps by one channel a cycle until
  ``line_wr.last`` on channel 15 unless ``enable`` falls, and is followed by
  ``pass.ready``.
* No write takes place while ``pass.running`` or ``pass.ready`` is high.
* ``pass.ready`` rises only after a write with ``line_wr.last``, stays high
  until ``pass.take`` or ``enable`` low, and falls after ``pass.take``.
