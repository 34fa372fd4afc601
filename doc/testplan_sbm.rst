Soft-buffer manager testbench
=============================

The soft-buffer manager (``enm_sbm``) is tested alone in ``tb_sbm``, with the
real soft-buffer RAM behind it built from the macro models. The testbench
stands in for ingest, the decoder, the feedback unit and the control unit, and
drives each of their ports cycle by cycle. Every expected value comes from the
testbench's own model of the HARQ rules, the decode outcome, the pool and the
combining rules, written from the interface specification. The model knows
nothing of the manager's pipeline beyond the cycle counts that the manager's
unit document gives at its ports.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - ingest
     - Presents one descriptor at a time, either a chosen number of cycles
       after ``admit`` is seen high or at a chosen absolute cycle, and holds it
       until ``desc_ready``. Each burst is written into a free staging bank
       before its descriptor appears. A staging read returns the burst's LLR
       two cycles after ``rd_en`` and random data otherwise. A bank is reused
       only after ``bank_free``.
   * - decoder
     - Raises ``job.ready`` 0 to 10 cycles after ``job.valid``, then reads all
       317 words of the job's buffer and, for a quarter of the jobs, all 317
       words of another buffer in use. A request starts in 90% of the free
       cycles.
   * - feedback
     - Offers the outcome (pass or fail, and the rank) once the reads are
       back, after a delay or at an absolute cycle chosen per burst, and holds
       ``valid`` until ``ready``.
   * - control
     - Drives MAX_TX, LIFETIME and SHARE, a tick either every given number of
       cycles or at chosen cycles, flush starts, and ``room``, which drops in
       runs of up to 30 cycles in the random test.
   * - model
     - The process table (state, sequence number, delivery record, buffer,
       count, received mask, last named increment), the owner and lock of each
       buffer, the combined LLRs of each buffer and the tick history.
   * - scoreboard
     - Applies each operation to the model at its decision cycle and compares
       every port with the model.

Timing of the model
-------------------

A burst is decided three cycles after its descriptor handshake and a release
three cycles after its handshake. The decision event follows one cycle later.
An event in a cycle with no burst or release decision due is a TIMEOUT or a
flush step. The scoreboard therefore applies every operation in the manager's
own order, and a burst sees every timeout and flush step whose event came
before its decision.

The interface specification leaves the manager's internal delays open. The
manager's unit document fixes those from a tick to a buffer's age, from an
allocation to its first tick, from a configuration write to its use and from
a decision to ``pool_used``, and the model predicts the exact cycle from them.

.. list-table::
   :header-rows: 1

   * - Delay
     - Model
   * - a tick against an allocation or restart decided in cycle :math:`d`
     - the age counts the ticks from cycle :math:`d + 1`
   * - a tick against the cycle :math:`c` at which the reached flag is read
     - the flag counts the ticks up to cycle :math:`c - 2` and compares them
       with LIFETIME of cycle :math:`c - 1`. It gives the expired flag of a
       release decided in cycle :math:`c` and decides whether a TIMEOUT may be
       decided in cycle :math:`c`.
   * - a write of MAX_TX against a decision
     - the value of the decision cycle
   * - a write of SHARE against a burst's decision
     - the link's own count against the value of the decision cycle, the
       owed shares of all links summed from the value of two cycles before,
       less the link's own owed share from the value of one cycle before
   * - a decision against ``pool_used``
     - the new count from the cycle of the decision event

Two orders are left free by the interface specification, and there the
scoreboard accepts either outcome and follows the one seen. A timeout may be
taken in any cycle within its bound, so a burst can meet its process before
or after a TIMEOUT, and the TIMEOUT is applied when its event appears. A burst
of a flushed link sees each process either before or after its visit. A
process may have been visited before a burst decided at least one cycle per
lower process after the flush start, if no lower process is still active.
Where both cases give the same event, both are kept until a later event tells
them apart.

Checks
------

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - decision events
     - Every field of every event equals the model's, in order: the HARQ
       rules at the burst's decision, the decode outcome at the release's
       decision. An event with nothing to answer is an error.
   * - TIMEOUT
     - Names an active process whose buffer is unlocked and whose reached
       flag is set in the decision cycle, with the frame's sequence number
       and every other field zero. A buffer whose flag is set while it is
       unlocked must be freed within 300 cycles.
   * - flush
     - Events of type 0 name active, unlocked processes of the flushed link
       in ascending order, each once, with the abandoned flag.
       ``flush_busy`` rises after a start and, when it falls, no process of
       the link is left active unless a burst made it so during the sweep. A
       start while a flush runs is ignored.
   * - job
     - Offered for exactly the combined bursts, with the model's buffer (the
       lowest free one for a new frame) and received mask, after
       ``bank_free``, after every staging element was read, and no later than
       the combine cycle count of the combine document plus 4 cycles after
       the decision.
   * - soft-buffer contents
     - Every LLR of a received increment in every word read equals the
       model's combined value: the first arrival writes, a repeat adds with
       saturation to :math:`\pm 31`. Unreceived increments are not compared,
       as the decoder masks them. Bits 63 to 60 of a compared word are zero.
       Reads of a second buffer show that other processes' buffers do not
       change. Data returns two cycles after the request.
   * - staging reads
     - Only during a combine, only of the burst's bank and below the
       increment's length, never after ``bank_free``.
   * - bank release
     - One ``bank_free`` per descriptor, in the cycle of the decision event
       for a burst that is not combined.
   * - admission
     - ``admit`` is low while a burst is in flight, while a descriptor waits,
       while ``room`` is low and in a cycle with an event. A descriptor
       presented while no burst is in flight is taken within three cycles, and
       an offered release within four.
   * - pool
     - ``pool_used`` equals the model's count of allocated buffers in every
       cycle.
   * - handshakes
     - ``desc_ready`` and ``release_in.ready`` only with ``valid``, a job held
       until taken, no unknown strobe out of reset, no unknown event, job or
       staging address field while its strobe is high.
   * - progress
     - A cycle watchdog stops every test: 400,000 cycles for the directed
       tests and 2,500 cycles per burst for the random test.

The file list also takes the manager's bound checkers, so their assertions
run in every test.

Tests
-----

The list is ``dv/tests/sbm.list``. Each test ends with ``TEST PASSED`` or with
``TEST FAILED`` and its errors.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``sbm_rules``
     - Every row of the HARQ rules and of the decode outcome table, at least
       once, checked by the model's row counts. Repeats of increments 0 and 1
       with 60% of the LLRs at full scale saturate. The busy rows use a share
       of 4 with the link holding 4 buffers.
   * - ``sbm_expiry_race``
     - A burst of increment 1 for an active process whose buffer is one tick
       short of its lifetime, presented in every cycle from 3 before to 8
       after that tick, with a failing and with a passing decode. The burst
       must either be combined and answered with the expired flag, with no
       TIMEOUT while it is locked, or follow a TIMEOUT and be late. POOL
       returns to zero after each.
   * - ``sbm_release_grant``
     - A descriptor of the same process presented 0 to 6 cycles after the
       release handshake, once as increment 1 after a NACK (combined into the
       unlocked buffer) and once as a new frame after an ACK (granted the
       buffer just freed).
   * - ``sbm_release_timeout``
     - The tick that takes a buffer to its lifetime 3 cycles before to 3
       cycles after the release handshake of a failing decode. The answer is
       FAIL with the expired flag, or NACK followed by TIMEOUT.
   * - ``sbm_free_grant``
     - Link 0 at a share of 3, link 1 holding 11 buffers so that the free
       buffers equal the owed shares. A tick times out the oldest buffer of
       link 1 while a burst of link 0 is presented 0 to 8 and 40 cycles after
       it. Both the refusal and the grant must be seen.
   * - ``sbm_flush_locked``
     - A flush of a link while one of its processes decodes, another active
       and others with a record or counting, then a flush request of another
       link while it runs.
   * - ``sbm_flush_burst``
     - A burst of a flushed link, to a process with a record or a counting
       process, 0 to 40 cycles after the flush start.
   * - ``sbm_lifetime_lower``
     - LIFETIME written below the age of three unlocked buffers, and below
       the age of a locked one during its decode.
   * - ``sbm_pool_exhaust``
     - Six faded links with failing decodes take new frames until refused,
       then clear links 0 and 7 are granted within their share and link 7 is
       refused beyond it.
   * - ``sbm_seq_wrap``
     - A delivered sequence number 3, seven failed frames (decoded, then
       erased) and sequence 3 again, which must be a new frame.
   * - ``sbm_erased_max``
     - An erased fifth transmission at MAX_TX 5, an erased repeat after all
       five increments, an erased second transmission of a counting process
       at MAX_TX 2.
   * - ``sbm_expiry_decode``
     - The lifetime passing during a failing and a passing decode, and a NACK
       whose buffer then times out.
   * - ``sbm_restart``
     - A new frame on an active process near its lifetime. The buffer must
       not time out before the full lifetime from the restart.
   * - ``sbm_plan_cases``
     - The manager's own cases for the top-level plan that are not above:
       a record cleared by a refused burst, a sequence number reused while
       active, a count carried in the counting state.
   * - ``sbm_config_race``
     - MAX_TX written from 2 to 3 around the issue of an erased burst that
       takes a count to 2, and SHARE from 4 to 5 around the issue of a new
       frame of a link holding 4 buffers, from 4 cycles before to 6 cycles
       after the issue. The scoreboard predicts from the write's cycle
       whether the burst uses the new value.
   * - ``sbm_alloc_tick``
     - At a LIFETIME of one tick, a tick from 3 cycles before to 3 cycles
       after the decision that allocates a buffer, and the same around a
       restart. The failing decode's answer must be NACK for a tick up to
       the decision cycle and FAIL with the expired flag for a later one.
   * - ``sbm_reset``
     - A reset in a combine, in a decode and in a flush. Afterwards
       ``pool_used`` is zero, ``admit`` is high, no flush runs, no soft-buffer
       response appears, and a delivered, a counting and an active process all
       behave as idle without a record.
   * - ``sbm_random``
     - 300 bursts on six processes of each of four links. A node model
       follows each answer (the named increment after a NACK, a new frame
       after ACK, FAIL, DUP or TIMEOUT) with 20% erased bursts, 6% abandoned
       frames, 10% wrong increments and 5% wrong sequence numbers. 25% of the
       decodes pass. Ticks every 40 to 160 cycles, lifetimes of 500 to 60,000
       cycles, new MAX_TX (1 to 10), LIFETIME and SHARE (1 to 4) every 2,000
       to 6,000 cycles, a flush every 15,000 to 35,000 cycles, release delays
       up to 40 cycles. Three seeds.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``TEST``
     - ``sbm_rules``
     - test name
   * - ``BURSTS``
     - 200
     - bursts of the random test
   * - ``WATCHDOG``
     - per test
     - cycle limit

Running
-------

``make test-sbm`` runs the list in the simulator of the flow (see ``tools/``).
Verilator builds the same testbench once and runs every line of the list as
plusargs:

.. code-block:: sh

   verilator --binary --timing --assert --x-initial unique --top-module tb_sbm \
       -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -F dv/unit/sbm/tb_sbm.f -o tb_sbm
   obj_dir/tb_sbm +verilator+seed+1 +verilator+rand+reset+2 +TEST=sbm_expiry_race

Limits
------

* The scoreboard holds the manager to the delays of its unit document. A
  manager that met the interface specification with other internal delays
  would fail, so the testbench belongs to this microarchitecture.
* Flush steps on processes that are idle or counting send no event, so the
  order of the sweep is checked only through the events of active processes
  and through bursts that meet the sweep.
* The decoder stand-in never reads while a combine runs, because the manager
  offers a job only after its combine, so the port arbitration between the
  two is exercised only by the top-level tests.
* Only bursts of a correct length and of increments 0 to 4 reach the
  manager, as ingest discards the others. The manager's rule for an increment
  number above 4 is not simulated.
* The cycle of a flush visit and of a timeout is not predicted, only their
  order against the events seen and the bound of a timeout.
* SHARE never changes in two consecutive cycles in these tests, nor can it
  through the register port. Two such changes could make the owed total fall
  below the link's own owed share, and there the manager takes the difference
  as unsigned and the model as signed.

Results
-------

``make test-sbm`` ran the list on the simulator of the flow, and all 20 tests
passed with the exact delays of the model. Verilator 5.052 built the testbench
with the command above, which turns off the width warnings as the testbench
package does, and gave the same results for every test. The first
runs of ``sbm_release_grant`` showed a descriptor that had waited through a
burst taken in the cycle in which that burst's decision event was sent, which
the manager's bound checker refuses (``a_desc_answered``,
``a_decision_owed``). The manager now takes it in the following cycle.

Over the list the scoreboard compared 1,267 decision events, 222 TIMEOUT
notices and 818 jobs, and 1,339,710 LLRs in 304,781 soft-buffer words. Every
row of the HARQ rules and of the decode outcome was reached, the least often
being the busy refusal of a counting process (once) and the erased first
burst of a new frame on an active process (three times).

.. list-table:: Races against the cycle of a tick or a free
   :header-rows: 1

   * - Test
     - Result
   * - ``sbm_expiry_race``
     - The burst was resolved first, combined and answered with the expired
       flag, when presented from 3 cycles before to 3 cycles after the tick.
       From 4 cycles after, the TIMEOUT came first and the burst was late.
       This holds for the failing and the passing decode.
   * - ``sbm_release_timeout``
     - FAIL with the expired flag for a tick from 3 cycles before to 1 cycle
       after the release handshake, NACK followed by TIMEOUT for 2 and 3
       cycles after.
   * - ``sbm_free_grant``
     - BUSY for a burst presented 0 to 3 cycles after the tick, a grant from
       4 cycles after.
   * - ``sbm_flush_burst``
     - Processes met before their visit up to an offset of 8 cycles, after it
       from 16 cycles.
   * - ``sbm_config_race``
     - MAX_TX and SHARE written up to 3 cycles after the burst's issue, that
       is up to its decision, were used by the burst. Later writes were not.
   * - ``sbm_alloc_tick``
     - NACK for a tick from 3 cycles before the allocating or restarting
       decision to the decision cycle, FAIL with the expired flag for a tick
       1 to 3 cycles after it.

Each of the three rows of the mutant table for the manager that are expected
to be killed (M02, M08, M17), applied to a copy of the design, fails between 6
and 10 tests of the list, and the two rows proved equivalent (M11, M30) pass
every test. Five errors planted in copies of the testbench's model (combining
without saturation, a share rule without the owed shares, repeated NACKs
naming the last increment again, no expired flag, a delivery record kept by
another sequence number) each failed between 2 and 8 tests of the list as it
was before the exact delays. These model errors were not run again.

Two deliberate test bugs planted in copies of the manager's RTL show that the
exact delays are checked. ``scripts/sbm_plant.py`` applies each to a copy of
the tree and runs the whole list, and fails unless a test catches it
(``python3 scripts/sbm_plant.py --sim-cmd '<simulation command>'``). The
product RTL is never changed.

.. list-table:: Errors planted in copies of the RTL
   :header-rows: 1

   * - Planted error
     - Tests that fail
   * - ``age_early``: the age comparison counts the tick of its own cycle,
       so a buffer reaches its lifetime one cycle early
     - ``sbm_release_timeout`` (FAIL with the expired flag for a tick 2
       cycles after the release handshake)
   * - ``age_alloc_tick``: a tick in the cycle of the allocating decision is
       counted in the new age
     - ``sbm_alloc_tick``

With the model and the list as they were before the exact delays, both
planted errors passed every test.

Run on three jobs, the list takes about a minute.
