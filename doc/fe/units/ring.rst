Sample ring
===========

The sample ring (``enm_fe_ring``) keeps the newest 8,192 baseband samples in
one ``enm_ram_sp`` of 4,096 words of 64 bits, which the wrapper builds from
four 1,024 x 64 macros. Sample :math:`t` is stored in word
:math:`(t \bmod 8192) \gg 1`, in bits 31:0 for an even count and 63:32 for an
odd one, as {Q, I}. The single RAM port is shared by the writer and two readers
in a fixed frame of four cycles.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``bb``
     - ``enm_fe_bb_if.sink``
     - baseband samples, their counts and stale flags from the ddc
   * - ``corr_rd``
     - ``enm_fe_ring_rd_if.ring``
     - word reads of the correlator
   * - ``resamp_rd``
     - ``enm_fe_ring_rd_if.ring``
     - word reads of the resampler
   * - ``stat``
     - ``enm_fe_ring_stat_if.ring``
     - write pulse, newest count, fill, and ``corr_ready`` from the correlator
   * - ``ctrl``
     - ``enm_fe_ctrl_if.ring``
     - ``count_load`` in, ``fill`` out (FILL register)

Slot frame
----------

A 2-bit slot counter starts at 0 when reset ends and advances every cycle.

.. list-table:: Slots
   :header-rows: 1

   * - Slot
     - Owner
   * - 0
     - correlator
   * - 1
     - writer
   * - 2
     - correlator
   * - 3
     - resampler

A reader holds ``req`` and ``addr`` until ``gnt``. The grant is ``req`` in one
of the reader's own slots, so the correlator is granted at most every second
cycle and the resampler every fourth. A slot whose owner has no request leaves
the RAM idle. The read data of a grant in cycle :math:`g` is presented on
``rdata`` with ``rvalid`` in cycle :math:`g + 3` and only in that cycle. Both
readers share one ``rdata`` register and each has its own ``rvalid``.

Write path
----------

Whole words are written. An even sample is taken into a hold register, and
the odd sample that follows completes the word, which is written in the same
cycle as the odd sample is taken. The ring therefore raises ``bb.ready`` as
follows.

.. list-table:: Acceptance
   :header-rows: 1

   * - Sample count
     - ``bb.ready``
   * - even
     - ``corr_ready``
   * - odd
     - ``corr_ready`` and slot 1

Note that ``bb.ready`` depends on bit 0 of ``bb.count``, which is stable while
``bb.valid`` is high. An odd sample waits at most three cycles for slot 1.

A sample accepted in cycle :math:`a` raises ``written`` in cycle
:math:`a + 1`, and ``newest`` includes it from that cycle, as does ``fill``
unless the sample is stale. A read granted in cycle :math:`a + 1` or later returns it. An
even sample is returned from the hold register until its odd partner has been
written, because its word in the RAM is not yet written. The hold register is
copied at the grant and the copy travels with the read, so the next even
sample may enter the register before the data returns. The odd half of a word
whose even sample is still held is stale and is never readable under the ring
rule.

Fill and newest
---------------

``fill`` counts the accepted samples of the current numbering and saturates
at 8,192. ``newest`` is the count of the last accepted sample, and is all ones
after reset. A ``count_load`` clears the fill and empties the hold register.

A ``count_load`` can meet a sample of the old numbering in two ways. The
sample may be accepted in the cycle of the load itself, where the clear takes
precedence. Or the ddc completed it in or before that cycle without handing it
over yet, and it arrives with ``bb.stale`` set. Both are written,
raise ``written`` and become ``newest``, but the fill does not count them.
The ddc holds one sample at a time and offers them in order, so a stale
sample is accepted only while the fill is 0 and no reader can use it. The
first sample counted after a load carries the loaded value.

Because the ddc numbers its samples consecutively, every sample accepted while
the fill is non-zero carries ``newest + 1`` (modulo :math:`2^{32}`). The first
sample of a numbering may have an odd count, and its word is then written with
an even half of another numbering, which the fill never lets a reader use.

Readers apply the ring rule themselves: sample :math:`t` may be used only when
:math:`0 \leq \mathit{newest} - t < \min(\mathit{fill}, 8160)`, with the
difference taken modulo :math:`2^{32}` and read as signed.

Reset
-----

Reset clears the slot counter, the hold flag, the fill, the write pulse and
the read pipeline, and sets ``newest`` to all ones. The RAM and the data
registers are not cleared. ``bb.ready`` is low in every reset cycle.

Assertions
----------

The bound checker ``enm_fe_ring_chk`` checks the following:

* The slot counter advances by one every cycle.
* A word is written only in slot 1, the correlator is granted only in slots 0
  and 2, the resampler only in slot 3, and a request in its owner's slot is
  always granted.
* At most one access a cycle reaches the RAM port, and the port is enabled
  exactly for a write or a grant.
* Every grant returns ``rvalid`` 3 cycles later, and no ``rvalid`` comes
  without a grant 3 cycles earlier.
* A sample is accepted only with ``corr_ready`` high, and an odd sample only
  with its word write.
* ``written`` follows each acceptance by one cycle, and ``newest`` changes only
  then, to the accepted count.
* Every accepted sample carries ``newest + 1`` while the fill is non-zero,
  and a stale sample is accepted only while the fill is 0.
* The fill is cleared by ``count_load``, grows by one with each accepted
  sample that is not stale and stops at 8,192.
* Every half of a word granted to a reader that the ring rule allows holds
  the sample of that count and numbering, and the read returns its data. A
  stale sample counts as belonging to no numbering.
