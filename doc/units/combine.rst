Combine engine and soft-buffer port
===================================

The combine engine (``enm_sbm_combine``) moves one staged burst into its soft
buffer. It reads the staging bank in increment order, finds the mother
position of every element and updates the soft-buffer words by
read-modify-write. The first arrival of an increment writes its positions and
a repeat adds to them with saturation to :math:`\pm 31`. The soft-buffer port
(``enm_sbm_soft``) holds the soft-buffer RAM and shares its single port
between the decoder and the combine engine. Both modules sit inside the
soft-buffer manager.

Control
-------

.. list-table:: Combine control ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``start``
     - in
     - one-cycle pulse, only while idle
   * - ``start_buf``, ``start_inc``, ``start_bank``
     - in
     - soft buffer, increment and staging bank of the burst
   * - ``start_first``
     - in
     - 1 writes the positions (first arrival), 0 adds with saturation
   * - ``busy``
     - out
     - high from the cycle after ``start`` to the cycle of ``done``
   * - ``done``
     - out
     - one-cycle pulse, the cycle after the last write is granted

Walker
------

The walker visits the elements of the increment in mother order and issues
one staging read per element, with ``stage_rd_index`` equal to the element
number. It keeps the pattern position :math:`q`, the LLR slot within the word
and the word address. Three constant tables are derived from ``PunctInc`` at
elaboration: the first pattern position of each increment, the next pattern
position of the same increment, and the gap to the one after that. The gap of
the current element is registered, so a step adds at most 24 to the slot, and
comparisons with 10, 20 and 30 give the word step (0 to 3) and the new slot.
No divide is used. The walk ends after ``IncLen`` elements, so positions of
the last, short period are never reached.

The length and first-position tables are padded to the eight numbers that
``start_inc`` can carry, with 0 for increments 5 to 7. A start with one of
these numbers sets the last element index to 2,047, and the walk would write
past the end of the buffer. The engine does not guard against it. The
manager requires every descriptor to name an increment from 0 to 4
(Soft-buffer manager, section Burst sequence), and ingest meets this by
discarding any other burst as malformed.

The word address starts at :math:`320 b` (formed as :math:`256 b + 64 b`)
plus the word of the first position. An element that opens a new word also
needs a read of that word, and the walker waits on it until the read is
granted.

Element pipeline and merge
--------------------------

An element travels through three stages. Its staging LLR and, for the first
element of a word, the RAM word both arrive two cycles after the walker step,
and both are registered before the merge so that no arithmetic follows a RAM
output in the cycle it arrives. In the third stage the element is merged into
the current word.

.. list-table:: Merge
   :header-rows: 1

   * - Step
     - Work
   * - base
     - the registered RAM word for the first element of a word, else the
       current word
   * - update
     - the LLR replaces slot :math:`i` (first arrival) or is added to it with
       saturation to :math:`\pm 31` (repeat)
   * - hand-over
     - when the next word opens, the finished word goes to the write queue
   * - flush
     - after the last element, the current word goes to the write queue

Positions of other increments in the word keep their read value. Bits 63 to
60 are written as zero.

Port use and hazards
--------------------

Words are visited in ascending order and every word of a combine is read once
and written once, so a read never addresses a word with a write still
pending. Consecutive elements of one word meet in the current-word register,
which carries each update to the next element in the following cycle. A later
combine starts only after ``done``, and ``done`` follows the grant of the last
write, so the next read sees every write.

A word is open from its read grant to its write grant. At most four words are
open, and the write queue holds four entries. It only contains open words, so
it never overflows. Reads take the port before queued writes, because a
waiting read stalls the walker while a waiting write costs nothing. When four
words are open the walker holds and the queue drains. Every request can be
refused by ``ram_gnt``, and the engine then simply retries in the next cycle.

Cycle counts
------------

The counts below are from ``start`` to ``done`` with the port free of decoder
requests, for the current code tables.

.. list-table:: Combine cycles
   :header-rows: 1

   * - Increment
     - LLRs
     - Cycles
   * - 0
     - 1,318
     - 1,324
   * - 1
     - 264
     - 427
   * - 2
     - 526
     - 610
   * - 3
     - 526
     - 636
   * - 4
     - 528
     - 639

Increment 0 runs at one element a cycle plus 6 cycles of pipeline and final
write. The other increments touch a new word every one or two elements, and a
word costs two port cycles, so they are limited by the single RAM port.

Soft-buffer port
----------------

``enm_sbm_soft`` contains one ``enm_ram_sp`` of 10,240 words of 64 bits (ten
1,024 x 64 macros). It takes one access per cycle. A decoder request is always
taken (``req_ready`` is tied high), and the combine side is granted only in
cycles without one. Read data returns two cycles after the request, to the
side that asked, with ``rsp_valid`` or ``ram_rvalid``. The two valid pipelines
are reset, so no response appears after a reset.

Assertions
----------

The bound checker ``enm_sbm_combine_chk`` checks the following:

* ``start`` comes only while idle and names an increment up to 4.
* ``done`` comes only during a combine, and within a bound after ``start``.
* Neither port requests while idle, and a grant comes only with a request.
* Every read and write address lies in :math:`320 b` to :math:`320 b + 316` of
  the buffer of the combine in progress.
* At most four words are open, the write queue holds only open words, and
  both are empty after ``done``.
* ``ram_rvalid`` arrives exactly in the cycle in which the first element of
  a word expects its word.
