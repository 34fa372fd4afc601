Output unit
===========

The output unit (``enm_fe_out``) turns the resampler's beats into the
``m_bb`` stream. From the start beat it builds the eight header beats of the
interface specification (section "Output stream"), it rotates every sample by
:math:`\theta_j = j \cdot \mathit{rot}` with the shared CORDIC in rotation
mode, and it passes a cut beat on as the abort beat. All ``m_bb`` outputs come
from one register, which holds its beat until ``m_bb_tready``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``samp``
     - ``enm_fe_samp_if.sink``
     - start beat with the record, samples, cut beat
   * - ``m_bb``
     - ``enm_axis_if.source`` (32-bit data, 2-bit user)
     - output stream

Header
------

The start beat is accepted only when the unit is idle, that is after the
previous burst's last beat or cut beat has been loaded into the output
register. Its record is copied into eight 32-bit header words and the
rotation increment, and the phase :math:`\theta` is cleared. The header words
then leave one per accepted beat, the first with ``tuser[0]`` set.

.. list-table:: Header words
   :header-rows: 1

   * - Beat
     - Contents
   * - 0
     - 0xF5 in bits 31:24, class in 18:16, sequence number in 15:0
   * - 1
     - bits 47:16 of the refined first arrival
   * - 2
     - bits 15:0 of the refined first arrival in 31:16, :math:`N` in 15:0
   * - 3
     - step
   * - 4
     - Doppler scale :math:`a`
   * - 5, 6
     - bits 35:4 of the strongest metric of the first and second chirp
   * - 7
     - bits 41:10 of the window energy

Rotation
--------

A sample beat starts the rotator in the cycle it is accepted, with
:math:`(4 v^I, 4 v^Q)` (18 bits) and the angle :math:`\theta`, and
:math:`\theta` advances by the record's ``rot_inc`` two cycles later, which
keeps the handshake off the adder. The sum :math:`\theta` plus ``rot_inc`` is
formed in 16-bit halves in the two cycles after :math:`\theta` or ``rot_inc``
changes. It has settled in time, because the start beat sets both at least
two cycles before the first sample steps :math:`\theta`, and the next sample
waits for the rotator. The rotator finishes 17 cycles after its start, and
its result stays in its registers until the output register is free. Each
output is rounded to :math:`\mathrm{sat}((o + 2) \ggg 2, 16)` as it is
loaded, and the beat carries Q in bits 31:16 and I in 15:0, with ``tlast`` on
the sample that had ``samp.last``.

One sample is in the rotator or waiting for the output register at a time,
so the unit accepts a sample every 18 cycles while ``m_bb`` is ready. This is
well inside the resampler's rate. The first sample of a burst may be rotated
while the header beats are still leaving, and its result waits until the
header is out. A stalled ``m_bb`` holds the output register, then the
rotator's result, and then ``samp.ready`` stays low, which stops the
resampler.

Cut beat
--------

A cut beat is accepted only after every earlier sample has been loaded into
the output register and the register is empty. It is loaded as a beat with
``tlast`` and ``tuser[1]`` set and the delivered count in bits 15:0, so the
count always equals the sample beats of the burst on ``m_bb``. The unit is
then idle.

Reset
-----

Reset clears the output register's valid flag, the state and the rotator's
control, so ``m_bb_tvalid`` is low from the cycle after the first reset edge.
``samp.ready`` is low in every reset cycle. The header words and the phase are
not cleared, because each start beat loads them.

Assertions
----------

The bound checker ``enm_fe_out_chk`` reads the framing back from ``m_bb``
itself and checks the following:

* ``m_bb_tvalid`` is low after a reset cycle, and once high it stays high
  with stable data, user bits and ``tlast`` until accepted.
* A start beat comes only between bursts and carries the marker, and every
  other beat comes inside a burst.
* Header beats 1 to 7 carry no user bit and no ``tlast``, and header beat 2
  gives a non-zero :math:`N`.
* A burst without abort has exactly :math:`N` sample beats, with ``tlast`` on
  the last only.
* An abort beat has ``tlast``, comes after the header, and carries the number
  of sample beats delivered, which is below :math:`N`.
* The rotator finishes exactly 17 cycles after each start, and never without
  one.
