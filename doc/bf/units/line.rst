Delay line
==========

The delay line (``enm_bf_line``) keeps the newest 256 samples of every channel
in four banks, each one ``enm_ram_sp`` of 1,024 words of 16 bits (one SRAM
macro). Sample index :math:`s` of channel :math:`c` is stored in bank
:math:`s \bmod 4` at word :math:`64c + \lfloor s / 4 \rfloor \bmod 64`, so any
four consecutive samples of a channel lie in four different banks and are read
in one cycle.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``ctrl``
     - ``enm_bf_ctrl_if.line``
     - ``enable_rise``, which restarts the fill
   * - ``line_wr``
     - ``enm_bf_line_wr_if.sink``
     - frame writes from the receiver
   * - ``line_rd``
     - ``enm_bf_line_rd_if.line``
     - engine reads, ``frame_index`` and ``fill``

Frame index and fill
--------------------

``frame_index`` is the sample index of the newest frame written. It is all
ones after reset, so the first frame written after reset has index 0, and it
advances by one, wrapping at 256, at the end of each cycle with
``line_wr.valid`` and ``line_wr.last``. The frame being written goes to sample
index ``frame_index + 1``. A write abandoned before its last channel leaves
``frame_index`` unchanged, and the next frame overwrites the same index.

``fill`` counts the frames completed since the last ``enable_rise`` and
saturates at 256. The count register is cleared at the end of the
``enable_rise`` cycle, and ``fill`` reads zero in that cycle as well, so the
fill restarts at zero from the first cycle in which ``enable`` is high.

Writes
------

A write of channel :math:`c` in cycle :math:`t` goes to the bank of
``frame_index + 1`` in the same cycle, with no register in front of the RAM.
Writes and reads share the single port of each bank. The receiver writes only
while no pass is running, and the engine reads only while one runs, so the two
never meet on a bank. If they did, the write would take the port.

Reads
-----

A read request in cycle :math:`t` carries a channel, the sample index of lane
0 and a lane enable for each of the four lanes. Lane :math:`k` holds sample
index :math:`(\mathit{index} - k) \bmod 256`. Bank :math:`b` serves lane
:math:`(\mathit{index} - b) \bmod 4` and is enabled only when that lane is.
Its word is :math:`64c + \lfloor \mathit{index} / 4 \rfloor`, less one when
:math:`b` is above :math:`\mathit{index} \bmod 4`.

.. list-table:: Read pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - :math:`t`
     - bank enables and addresses, RAM access
   * - :math:`t + 2`
     - RAM output register, lane rotation by :math:`\mathit{index} \bmod 4`
   * - :math:`t + 3`
     - ``line_rd.data`` from the lane register

The lane enables and the rotation travel with the read for two cycles. A lane
that was not enabled, and every lane in a cycle without a read, is zero on
``line_rd.data``.

Reset
-----

Reset sets ``frame_index`` to all ones and clears the fill, the lane enable
and rotation pipeline and the lane register. The banks are not cleared. The
fill bounds what the engine reads.

Assertions
----------

The bound checker ``enm_bf_line_chk`` checks the following:

* No bank is read and written in the same cycle, at most one bank is written,
  and exactly one bank is read for each enabled lane of a request.
* ``frame_index`` advances by one with each completed frame and holds
  otherwise.
* ``fill`` is zero in the cycle of ``enable_rise``, grows by one with each
  completed frame up to 256 and holds otherwise.
* A lane that was not enabled three cycles earlier reads zero.
* An enabled lane reads, three cycles after the request, the sample last
  written at its channel and index, as kept by a shadow of every write since
  reset.
