Output unit
===========

The output unit (``enm_bf_out``) places the beam samples of every pass into a
FIFO of 32 beats in flops and presents them on ``m_beam``. It decides at each
pass start whether the pass's group gets a place or is dropped, and it keeps
the sticky discontinuity mark that goes on ``m_beam_tuser``. The rules it
implements are those of the interface specification, sections "Output
stream" and "Counters and interrupt".

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``ctrl``
     - ``enm_bf_ctrl_if.out``
     - mark events in, ``ev_drop`` out
   * - ``pass``
     - ``enm_bf_pass_if.out``
     - ``take`` and the beam mask captured with it
   * - ``beam``
     - ``enm_bf_beam_if.sink``
     - beam samples of the engine, one every 64 cycles
   * - ``m_beam_*``
     - flat
     - output stream (16-bit data, 3-bit dest, user, last)

Places and drops
----------------

A counter of groups holding places (0 to 4) is incremented by a take that
finds room and decremented when a beat with ``m_beam_tlast`` is accepted. The
take in cycle :math:`P` reads the counter's registered value, so a group
whose last beat is accepted in cycle :math:`P` still counts as holding its
place. With four places held the group is dropped, ``ctrl.ev_drop`` is high
in cycle :math:`P` and none of the pass's beats are written. Since a group
has at most eight beats, four places never need more than the 32 entries.

The beam mask passed at the take must not be zero, because a group without
beats would hold its place forever. BEAM_MASK refuses zero, so this cannot
happen in the block.

Mark
----

The mark is one flop. It is set from cycle :math:`e + 1` by a pulse in cycle
:math:`e` of ``ev_overrun``, ``ev_frame_err``, ``ev_commit_done``,
``enable_rise`` or the unit's own drop. A take that finds room copies the mark
as it reads in cycle :math:`P` into its group and clears it from
:math:`P + 1`, unless one of the events is also high in cycle :math:`P`, in
which case the mark stays set for the next group. ``enable_rise`` comes in the
cycle after the ENABLE write, which is one cycle later than the
specification's :math:`w + 1`. No pass can start in between, so no group sees
the difference.

Group contexts
--------------

The take captures the group's place, mark and beam mask. Beam 7 of a pass is
written in :math:`P + 522`, after the next take can already have happened,
so a second register holds the context of the group whose beats are
arriving. It is loaded from the take's context with beam 0, which comes in
:math:`P + 74` when no later take is possible. Beam 0 itself uses the take's
context directly.

A beat with ``beam.valid`` and beam :math:`b` is written when the group holds
a place and bit :math:`b` of its mask is set. It carries the sample, :math:`b`
as the destination, the group's mark, and ``last`` when no higher bit of the
mask is set.

FIFO
----

The FIFO is an array of 32 entries of 21 bits with write and read pointers
and a count of the entries written and not accepted. The head entry is also
held in an output register that drives every ``m_beam`` output, and
``m_beam_tvalid`` is its valid flag.

.. list-table:: Head register
   :header-rows: 1

   * - Cycle state
     - Next head
   * - empty
     - the beat written in this cycle, if any
   * - valid, not accepted
     - unchanged
   * - valid, accepted, two or more entries
     - the entry after the read pointer
   * - valid, accepted, one entry
     - the beat written in this cycle, if any

The next head is selected from the count, the array and the incoming beat
before the handshake, so ``m_beam_tready`` only enables the head register,
the read pointer, the count and the place counter. A beat written in cycle
:math:`x` is valid from :math:`x + 1` at the earliest. With ``m_beam_tready``
high and the FIFO empty, beam :math:`b` of a pass started in :math:`P` is
accepted in :math:`P + 64b + 75`.

Reset
-----

Reset clears the place counter, the mark, the pointers, the count, the
head's valid flag and the valid place flags of both contexts, so
``m_beam_tvalid`` is low from the cycle after the first reset edge. The array
and the head's data are not cleared, because nothing reads them before a
beat is written.

Assertions
----------

The bound checker ``enm_bf_out_chk`` keeps its own count of places, its own
mark and a shadow FIFO of the beats that should be written, and checks the
following:

* ``m_beam_tvalid`` is low after a reset cycle, and once high it stays high
  with stable data, dest, user and last until accepted.
* ``ev_drop`` is high only with a take, and exactly when four groups hold
  places. No more than four groups ever hold places.
* The beam mask at a take is not zero, and beams arrive in order 0 to 7.
* A beat is written exactly when its beam is enabled and its group has a
  place, so a dropped group writes nothing.
* The beats written and not accepted never exceed 32, and
  ``m_beam_tvalid`` is high exactly when one was written before the cycle.
* Every accepted beat equals the shadow FIFO's head in sample, beam, mark and
  last, which gives beam order, ``m_beam_tlast`` on the highest enabled beam
  and one mark per group.
