Transmit unit
=============

The transmit unit (``enm_transmit``) stores payloads in 32 slots and
regenerates any coded increment of a stored frame on request. Commands arrive
on ``s_pay`` and each increment leaves on ``m_mod`` as one packet. The command
and packet formats are given in the interface specification, sections
"Transmit commands (s_pay)" and "Modulator stream (m_mod)".

The unit has four parts: the command parser with the slot table, the encoder,
two interleave banks and the read-out. A job (slot and increment, with the
slot's link, process and sequence number) passes from the parser through a
one-entry job register to the encoder, which fills one bank in mother order.
The read-out then empties that bank in transmit order while the encoder fills
the other one.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``enm_transmit``
     - input register, parser, slot table, job register, payload RAM, bank
       hand-over
   * - ``enm_tx_encoder``
     - payload fetch, CRC-24, rate-1/3 encoder, puncturing, lane packing
   * - ``enm_tx_ilv``
     - two interleave banks of 2,048 bits in flops
   * - ``enm_tx_readout``
     - interleaver index, bit packing, ``m_mod`` output register
   * - ``enm_tx_pkg``
     - bank sizes and the job type

Command parser
--------------

Every ``s_pay`` beat is first registered, and the parser works on the
registered beat. ``s_pay_tready`` is high when that register is empty or its
beat is consumed in the same cycle, so the port takes one beat a cycle when
nothing stalls. It is low while ``rst_n`` is low.

The parser has two states. In the header state a beat without start is
discarded, which covers the beats after reset and the rest of a packet that
ended in an error. A start beat is decoded as follows.

.. list-table:: Header actions
   :header-rows: 1

   * - Command
     - Condition
     - Action
   * - LOAD
     - inc 0 to 4, no tlast
     - slot marked empty, link, process and sequence number stored, word
       state entered
   * - LOAD
     - inc 0 to 4, tlast
     - slot marked empty, command error
   * - LOAD
     - inc 5 to 7
     - command error, slot unchanged
   * - SEND
     - inc 0 to 4, tlast, slot valid
     - job issued
   * - SEND
     - otherwise
     - command error
   * - RELEASE
     - tlast, slot valid
     - slot marked empty
   * - RELEASE
     - otherwise
     - command error
   * - 0
     - any
     - command error

In the word state every beat is written to the payload RAM at
slot·32 + word. The 32nd word with ``tlast`` marks the slot valid and issues
the job. A word with ``tlast`` before the 32nd, or a 32nd word without it, is a
command error and returns the parser to the header state, where the remaining
beats of the packet are discarded. A start beat in the word state is a command
error that cuts the LOAD. The start beat is not consumed in that cycle and is
decoded as a header in the next, so at most one error is raised per cycle and
``ctrl.tx_error`` is a registered one-cycle pulse per error.

Slot registers
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits per slot
     - Reset
   * - valid
     - 1
     - 0
   * - link, process, sequence number
     - 11
     - none, guarded by valid

A job copies the slot's link, process and sequence number when it is issued,
so a later RELEASE or LOAD of the slot cannot change a packet already queued.

Stalls
~~~~~~

The registered beat waits in these cases:

.. list-table::
   :header-rows: 1

   * - Beat
     - Waits while
   * - LOAD header with inc 0 to 4
     - the job register or the encoder holds a job of the same slot
   * - valid SEND
     - the job register is full and the encoder does not take its job in
       this cycle
   * - LOAD word
     - the encoder reads the payload RAM in this cycle
   * - 32nd LOAD word
     - as a LOAD word, and the job register is full

The first case keeps commands in order. The encoder reads a slot's words over
about a thousand cycles, and a new LOAD of the same slot would otherwise
overwrite words that an earlier SEND still has to read.

Encoder
-------

The encoder starts a job when the job register is full, the encoder is idle
and the bank it writes next is empty. It reads payload word 0, waits for the
RAM's two-cycle latency and then runs one trellis step a cycle for 1,054
steps. Word :math:`w + 1` is read at step :math:`32w` and held until word
:math:`w` has shifted out.

.. list-table:: Information bit of step t
   :header-rows: 1

   * - Steps
     - Bit
     - CRC register
   * - 0 to 1,023
     - payload bit, least significant bit of the word first
     - updated with the bit
   * - 1,024 to 1,047
     - CRC register bit 23
     - shifted left
   * - 1,048 to 1,053
     - 0
     - unused

The 6-bit history and the information bit form the generator taps, with the
current bit at tap 6. A 24-bit mask of the pattern positions of the job's
increment is formed at the start and rotated by three positions every step,
so its lowest three bits select the kept outputs of the step. The kept bits
are packed into up to three consecutive lanes and written, one cycle later,
at the next free positions of the bank. The position count at the last step
equals the increment length :math:`N_k` of the code tables.

Interleave banks and read-out
-----------------------------

Each bank holds 2,048 bits in flops, arranged as 512 rows of four, with a
three-lane write port and a single-bit read port. The three consecutive
positions of a write fall in the addressed row and the row after it, so each
flop selects between two column bits and the lanes are steered once per
column rather than once per flop. A bank is full from the encoder's last write until the
read-out has pushed the packet's last beat. The encoder fills the banks
alternately and the read-out empties them in the same order, so packets leave
in job order.

The read-out sends the header beat, then reads one bit a cycle at index
:math:`\pi_k(i)`. The index starts at :math:`b_k` and advances by
:math:`a_k`, and :math:`p + a_k` and :math:`p + a_k - N_k` are formed in
parallel so that the sign of the second selects the next index without a
divider. The bit read is registered and placed at bit :math:`i \bmod 32` of a
packing register, which is cleared for every beat, so bits past :math:`N_k`
are zero. A full packing register moves to the ``m_mod`` output register when
that register is free.

Cycle counts
------------

.. list-table::
   :header-rows: 1

   * - Operation
     - Cycles
   * - encoding of one increment
     - 1,058 from one start to the next
   * - read-out of an increment with ``m_mod_tready`` high
     - :math:`N_k + 2 \lceil N_k / 32 \rceil + 1`
   * - LOAD on ``s_pay`` with no stall
     - 33, plus one per payload read of the encoder

With both banks in use, increments leave back to back at the slower of the
encoder and the read-out. With the current code tables increment 0 (1,318
bits, 1,403 cycles of read-out) is bound by the read-out and the others by the
encoder.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Words x bits
     - Port use
   * - payload
     - 1,024 x 32 (one macro)
     - LOAD writes and encoder reads, encoder first

Reset
-----

Reset empties every slot, the job register and both banks, and returns the
parser to the header state. ``m_mod_tvalid`` is low during reset, and a packet
in flight on ``m_mod`` is abandoned. RAM and bank contents are never read
before they are written again.

Checks
------

The bound checker (``enm_transmit_chk``) asserts:

* ``s_pay_tready`` and ``m_mod_tvalid`` low during reset,
* ``m_mod_tvalid`` and the beat held until ``m_mod_tready``,
* every ``m_mod`` packet a header with the increment's length and
  :math:`\lceil N_k / 32 \rceil` data beats, ``tlast`` on the last only,
* a slot turning valid only on the 32nd word of its own LOAD,
* a single user of the payload RAM port per cycle, and no LOAD word written
  to a slot that a queued or running job reads,
* the encoder writing only an empty bank, and its position count equal to
  :math:`N_k` at the end of each job,
* code tables that fit the banks, with :math:`a_k` and :math:`b_k` below
  :math:`N_k`.
