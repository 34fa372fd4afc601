Steering unit
=============

The steering unit (``enm_bf_steer``) holds the shadow steering table and
turns a committed steering set into taps. On COMMIT its generator computes the
16 taps of each of the 128 pairs of a beam and a channel on one multiplier,
writes them into the inactive tap bank with the integer delays and the beam
mask, and swaps the banks between passes. The engine reads the active bank
and delay table through ``enm_bf_tap_if``. The multiplier datapath sits in
its own module (``enm_bf_steer_mac``).

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``ctrl``
     - ``enm_bf_ctrl_if.steer``
     - commit pulse and shadow masks in, table port, pending, valid and the
       COMMIT_DONE event out
   * - ``pass``
     - ``enm_bf_pass_if.steer``
     - ``running`` in
   * - ``tap``
     - ``enm_bf_tap_if.steer``
     - swap, active bank, beam mask, tap word reads and integer delays

Structure
---------

.. list-table:: Storage
   :header-rows: 1

   * - Store
     - Size
     - Implementation
   * - shadow table
     - 128 x 32 bits
     - ``enm_ram_sp``, flops, with 128 written flags
   * - tap banks
     - 2 x 512 x 64 bits
     - two ``enm_ram_sp``, one 512x64 macro each
   * - integer delays
     - 2 x 128 x 8 bits
     - flops
   * - beam masks
     - 2 x 8 bits
     - flops
   * - captured channel mask
     - 16 bits
     - flops

Entry :math:`16b + c` of the table holds the delay in bits 15:0 and the
weight in bits 31:16 of STEER[b][c]. The table RAM has no reset, so a flag
per entry, cleared by reset and set by a write, selects between the RAM and
the reset entry (delay 0, weight 0x0800) as the read data leaves the RAM.

The table port is shared by three requests. A write (``tbl_wr``) and a read
from control (``tbl_rd``) always take it, and the generator fetches only in a
cycle that neither uses. Every read from control is answered with
``tbl_rd_valid`` and ``tbl_rdata`` exactly two cycles later, also during
generation. Control refuses table writes while a commit is pending, so the
generator competes only with reads, which come at most once every four
cycles.

Commit and swap
---------------

Cycles are counted from the access phase :math:`c` of the COMMIT write, and
``commit`` arrives in :math:`c + 1`. In that cycle the shadow channel mask is
captured for the generator and the shadow beam mask is written into the
inactive bank's mask. ``commit_pending`` is high from :math:`c + 1` (from the
pulse itself in that cycle) through the swap cycle :math:`S`. A 14-bit
counter reads :math:`n` in cycle :math:`c + n` and stops at GenCycles
(14,400), and generation is done when it gets there.

The swap takes place in the first cycle :math:`S \geq c + 14400` in which no
pass started before :math:`S` is running. ``tap.swap`` and
``ev_commit_done`` pulse in :math:`S`, ``tap.active_bank`` flips from
:math:`S + 1` and ``bank_valid`` is high from :math:`S + 1` until reset.

The engine must not start a pass in :math:`S`, so the swap cannot depend on
a ``pass.running`` that already includes such a pass. The unit therefore
registers ``pass.running`` and counts the consecutive running cycles modulo
512. A pass seen running in :math:`S - 1` still runs in :math:`S` unless
:math:`S - 1` was its 512th cycle. This keeps ``tap.swap`` a function of
registers only, so no combinational loop is formed with the engine's pass
start, and it relies on every pass running exactly PassCycles (512) cycles.

Generator schedule
------------------

The 16 taps of a pair share the fraction :math:`f` and the weight :math:`w`,
so they are interleaved through the seven rounds of a pair: six Horner rounds
(:math:`p = 5` down to 0) and the weight round. Round :math:`r` of tap
:math:`j` of pair :math:`k` is issued in cycle

.. math::

   c + 8 + 112 k + 16 r + j

so the multiplier issues in every cycle from :math:`c + 8` to
:math:`c + 14343`, 112 cycles a pair and 14,336 for the 128 pairs.

.. list-table:: Schedule
   :header-rows: 1

   * - Cycle
     - Work
   * - :math:`c + 1`
     - ``commit``, masks captured, fetch state cleared
   * - :math:`c + 2`
     - fetch of entry 0, or :math:`c + 3` when a table read takes the port
   * - :math:`c + 7`
     - entry 0 loaded into the pair registers
   * - :math:`c + 8 + 112 k`
     - first issue of pair :math:`k`, and the fetch of entry :math:`k + 1`
   * - :math:`c + 111 + 112 k + 4 g`
     - word :math:`g` of pair :math:`k` written
   * - :math:`c + 14347`
     - last tap word written
   * - :math:`c + 14400`
     - generation done

An entry is fetched into a prefetch register once the previous one has
moved to the pair registers, and a fetch that meets a table read waits for
the next free cycle. The entry of pair :math:`k + 1` is back about 100
cycles before it is needed, so the issue schedule never waits. The integer
delay :math:`\lfloor d / 256 \rfloor` is written into the inactive delay
table as the entry arrives, and the pair registers take :math:`f`, the low
byte of the delay, and :math:`w` at the end of the previous pair. A channel
that is muted in the captured channel mask is given the weight zero in the
weight round, which makes every tap of the pair zero.

Multiplier pipeline
-------------------

The multiplier is 24 x 16 bits signed, with registered inputs. To meet the
clock it is split on the second operand into two partial products of 24 x 8
bits, which are registered and then summed into a registered product. The
first operand is the coefficient :math:`C_{j,6}` in
round 0 and the tap's running value :math:`a` after that. The second operand
is :math:`f` (zero-extended) in the Horner rounds and :math:`w` in the
weight round.

.. list-table:: Pipeline
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - issue
     - :math:`t`
     - operands selected and registered, with the offset of the round
   * - partial products
     - :math:`t + 1`
     - the first operand times the low byte (zero-extended) and times the
       high byte (signed) of the second, both registered
   * - multiply
     - :math:`t + 2`
     - high product shifted left by 8 plus low product, 40-bit product
       registered
   * - round
     - :math:`t + 3`
     - product plus offset (41 bits), :math:`a` (bits 31:8) and the
       saturated tap (bits 40:22) registered
   * - loop
     - :math:`t + 5` to :math:`t + 16`
     - :math:`a` passes 12 registers and is taken by the issue of the next
       round of the same tap in :math:`t + 16`

The offset of a Horner round is :math:`256 C_{j,p} + 128`, so one adder
gives :math:`C_{j,p} + \lfloor (a f + 128) / 256 \rfloor`. The offset of the
weight round is :math:`2^{21}`, and bits 40:22 of the sum are saturated to 16
bits. The coefficients come from the generated Farrow table (CoefW 24,
CoefFrac 22, FarrowOrder 6). Taps leave the round stage in tap order. Taps
:math:`4g` to :math:`4g + 2` are held, and with tap :math:`4g + 3` they form
word :math:`64b + 4c + g`, tap :math:`4g + k` in bits :math:`16k + 15` to
:math:`16k`.

Bank ownership
--------------

The generator writes only the inactive bank, the complement of
``tap.active_bank``, and the bank does not change while a commit is pending.
The engine names its bank in ``tap.rd_bank``, and ``tap.rd_data`` comes from
that bank two cycles after ``tap.rd_en``. Because a swap takes place only
between passes, the engine reads the active bank while a commit is pending
and never meets a generator write. ``tap.delay_value`` is the integer delay
of ``tap.delay_pair`` in the active delay table, combinational from the
flops, and ``tap.beam_mask`` is the active bank's mask.

The bound checker (``enm_bf_steer_chk``) asserts that a bank write never goes
to the active bank or to the bank the engine reads in the same cycle, that
the swap comes only with no pass running and in the first cycle allowed after
GenCycles, that all 512 words are written by then, that the prefetched entry
is ready at every pair load, the relations of ``commit_pending``,
``bank_valid``, ``tap.swap`` and ``ev_commit_done``, and that
``tbl_rd_valid`` follows ``tbl_rd`` by exactly two cycles.

Reset
-----

Reset clears the pending commit, the generation counter, the issue and fetch
state, the written flags, the read pipelines, the pass count, the bank
valid flag and the active bank (bank 0). A generation in progress ends
without a swap, and the partly written inactive bank is rewritten by the
next commit. The tap banks, delay tables, beam masks and the table RAM are
not cleared, because they are read only after a swap or through a written
flag. ``tap.swap`` and ``ev_commit_done`` are low in reset.
