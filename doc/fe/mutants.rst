Front end mutants
=================

The table ``dv/fe/mutants/mutants.tsv`` holds 30 deliberate test bugs in the
front end RTL. Each row is a one-line fault that is applied only to a copy of
the tree under the build folder, so the product never contains a mutant and
has no switch that selects one. A row names the file and line, the old and new
text, the test that must catch the fault, whether continuous integration runs
it (``ci``), the expected outcome (``expect``), which is ``killed``,
``equivalent``, ``waived`` or ``survived``, and for a row that is not killed the
reason (``reason``).

Drawing the rows
----------------

The rows were drawn once by ``scripts/mutants.py draw --block fe``, before any
run, from the lines of the seven units under ``rtl/fe`` (ddc, ring, corr, sync,
resamp, out and control). The candidates, the fault operators, the split into
15 control and 15 data rows and the share of each unit follow the rules of the
HARQ block's table, given in the section Drawing the rows of the Mutants
document. The pools are put in order by ``shuf`` with a fixed random source
made from the string ``enamel-fe-mutants``. Rows are never drawn again. A row
leaves the table only when its line is gone or its fault does not build, and a
later draw only adds rows.

The runner finds a row's line by its text, taking the match nearest to the
recorded line number. The old text of F05 occurs four times in
``enm_fe_resamp_farrow.sv``. The row stands for the clear of ``w_valid``, which
is the match at line 172.

Running the rows
----------------

A single row is run with::

   python3 scripts/mutants.py run --block fe --ids F04 --sim-cmd '<simulation command>' --build build/mutants-fe

The runner copies ``rtl/``, ``dv/`` and ``scripts/`` to a folder of the row,
replaces the row's line there, writes the stimulus of the row's test with the
generator and runs the test through ``scripts/run_tests.py`` with the seed of
``dv/fe/tests/top.list``. A mutant is killed when the test fails by its own
checks, by a bound checker or by the testbench's cycle watchdog. A build error
or a wall-clock time-out is reported as such and is never a kill.

``make mutants-fe-ci`` runs every row marked ``ci``, which is every row of the
table. Rows expected ``equivalent`` or ``waived`` are listed as not run, and a
row expected to survive is run and must survive. The target fails when a row
expected to be killed survives, when a row proved equivalent is killed, or when
a row ends in a build error, a missing line or a time-out. Each killing test was chosen as the shortest test of the list that
kills its row. The whole run took 1 minute 54 seconds on two jobs, with 4
minutes 42 seconds of processor time, so on eight jobs it is bound by its
longest row (under a minute). The eight-job figure is an estimate.

Outcomes
--------

.. list-table:: Outcome of every row
   :header-rows: 1

   * - Row
     - Unit
     - Kind
     - Outcome
     - Test or reason
   * - F01
     - control
     - control
     - killed
     - ``regs_access``
   * - F02
     - corr
     - control
     - killed
     - ``burst_a0``
   * - F03
     - sync
     - control
     - killed
     - ``multipath_rising``
   * - F04
     - out
     - control
     - killed
     - ``queue_busy``
   * - F05
     - resamp
     - control
     - equivalent
     - clear of ``w_valid`` on a flush, see below
   * - F06
     - ddc
     - control
     - killed
     - ``burst_a0``
   * - F07
     - ring
     - control
     - waived
     - held sample marked valid on a count load, see below
   * - F08
     - control
     - control
     - killed
     - ``regs_counters``
   * - F09
     - sync
     - control
     - waived
     - reset value of the multiplier's first valid stage, see below
   * - F10
     - sync
     - control
     - killed
     - ``multipath_rising``
   * - F11
     - sync
     - control
     - killed
     - ``multipath_rising``
   * - F12
     - control
     - control
     - killed
     - ``regs_access``
   * - F13
     - out
     - control
     - equivalent
     - ready with valid low or in reset, see below
   * - F14
     - resamp
     - control
     - killed
     - ``burst_ap4``
   * - F15
     - resamp
     - control
     - killed
     - ``burst_ap4``
   * - F16
     - sync
     - data
     - killed
     - ``multipath_rising``
   * - F17
     - corr
     - data
     - killed
     - ``corr_saturation``
   * - F18
     - ddc
     - data
     - killed
     - ``overrun``
   * - F19
     - ring
     - data
     - killed
     - ``burst_a0``
   * - F20
     - resamp
     - data
     - killed
     - ``burst_ap4``
   * - F21
     - out
     - data
     - killed
     - ``burst_ap4``
   * - F22
     - control
     - data
     - equivalent
     - class index of a format register, see below
   * - F23
     - sync
     - data
     - killed
     - ``multipath_rising``
   * - F24
     - sync
     - data
     - killed
     - ``multipath_rising``
   * - F25
     - sync
     - data
     - killed
     - ``multipath_rising``
   * - F26
     - corr
     - data
     - killed
     - ``burst_a0``
   * - F27
     - ddc
     - data
     - killed
     - ``overrun``
   * - F28
     - ddc
     - data
     - killed
     - ``burst_a0``
   * - F29
     - ddc
     - data
     - killed
     - ``burst_a0``
   * - F30
     - resamp
     - data
     - killed
     - ``burst_ap4``

Every test named is in the top-level testbench. A kill was taken as real only
when the log of the test showed a failed check, assertion or watchdog, and not
a build or generator error.

Equivalence proofs
------------------

A fault that cannot change any output is proved equivalent with eqy, as for the
HARQ block, on the smallest module that holds its line. The configurations of
each such row are in ``dv/fe/mutants/eqy/<id>/``, and ``make mutants-fe-equiv``
runs them outside CI through ``dv/fe/mutants/eqy/prove.py``. The script takes
the proof steps of the HARQ rows (``dv/mutants/eqy/prove.py``) with the front
end's table: it copies ``rtl/`` to the build folder, applies the row's fault to
the copy and runs every eqy (``.eqy``) and SymbiYosys (``.sby``) configuration
of the row with the unchanged RTL as gold and the copy as gate. The row is
equivalent only when each of them proves. An eqy run fails when a partition is
not proved, when a pinned partition does not exist, or when a partition that
holds an unmatched signal was not pinned or did not pass its pinned strategy.
The front end's script makes that last check itself: it reads every name of
each partition's netlist and matches each unmatched name against them as a
pattern, as eqy does, so ``u_farrow.g_horner*.taken_q`` finds
``u_farrow.g_horner[0].taken_q``. It also fails when no partition holds any
unmatched name, because the names were then not read.
A SymbiYosys run fails unless it ends in a finished proof. Each module is read
by Yosys through ``read_slang`` in a wrapper with flat ports
(``control_ports.sv``, ``farrow_ports.sv``, ``F13/resamp_ports.sv`` and
``F13/out_probe.sv``).

F22 changes the class index of a format register access from
``(paddr - RegFormatBase) >> 4`` to ``(paddr + RegFormatBase) >> 4``. The index
is three bits wide and ``RegFormatBase >> 4`` is 8, so both give the same index
for every address. The proof is combinational on ``enm_fe_control``, and the
partition of ``format_idx`` is pinned to the SMT strategy. It takes 2 minutes
20 seconds on two jobs. The configuration fails, as it must, when the new text
adds one more class stride (``+ 12'd16``).

F05 makes the interpolator clear ``w_valid`` on a flush only when reset is
asserted too. A flush resets the Horner state to idle and empties the tap sum
pipeline, so a ``w_valid`` left standing is taken in the second flush cycle and
then cleared, and no new sum arrives meanwhile. The resampler drives flush from
its state: a cut or a finished burst holds it for three cycles or more (cut or
drain, idle, check), and it is high for the two cycles after the last reset
edge. The stale sum is therefore taken and dropped while flush is still high,
and the only value left different is the Horner input register ``taken_q``,
which the next take overwrites before it is used. On its own the interpolator
is not equivalent, because a flush of one cycle would let the stale sum through.
The proof is on ``enm_fe_resamp_farrow`` in a wrapper that gives flush the
resampler's shape: a flush request held for a second cycle, or the two cycles
after a reset edge. The resampler's bound checker asserts that shape in every
top-level test: ``a_flush_hold`` requires a flush, once raised out of reset, to
stay high for at least three cycles, and ``a_flush_after_reset`` requires it
to be high in the first two cycles after reset. Both fail on a copy of the RTL
whose flush is low in the idle state. The flush path, ``w_valid``, ``w_set``, ``w_take``,
``tag_valid``, the Horner state, ``taken_q`` and the two halves of ``y`` are left
unmatched, and every partition that holds them is pinned to a property directed
proof (``abc pdr`` through SymbiYosys, with X propagation), which finds the
invariant that ties the gold and gate copies together. SMT k-induction is not
used there, because the two copies can stay apart unseen for as long as no
sample is started. The unpinned partitions are proved by the SAT strategy.
Earlier configurations, with flush a free input or without the reset cycles,
failed on traces that the resampler cannot produce (a flush of one cycle, and a
reset of one cycle with flush low), which shows that the wrapper's shape is
what the proof rests on. The proof of F05 took 78 minutes on two jobs (150
minutes of processor time), most of it in the 16 partitions that hold the
multipliers of the Horner steps, and every one of its 40 pinned partitions was
proved. Two earlier runs were stopped before the end, one by the script's
default time limit of 15 minutes, so the script now allows three hours. The
configuration was not checked against a fault that changes the outputs,
because every such run repeats the slow partitions.

``make mutants-fe-pins`` checks F05's pin list without the proofs, on the
partitions of eqy's setup step (``prove.py --pins-only``). Of the 1,147
partitions, the 40 that hold an unmatched name are exactly the 40 pinned ones,
and the check passes. The target then checks a copy of the configuration
without the pin of ``farrow_ports.u_farrow.g_horner.0.high_hh_q``, which holds
``taken_q`` and the halves of ``y`` of the first Horner step, and the check
refuses it as it must. The 78-minute proof itself was not run again, so the
status of each pinned strategy is that of the run above.

F13 widens the output unit's ready condition from ``rst_n && samp.valid`` to
``rst_n || samp.valid``. Out of reset it changes ``samp.ready`` only while
``samp.valid`` is low. The resampler reads ready only through
``samp_fire = samp_valid && samp.ready`` and
``samp_free = !samp_valid || samp.ready``, and neither depends on it then. In a
reset cycle in which the resampler offers a beat that the output unit could
take, the mutant takes it. Every register of the two units that has a reset is
reset in that cycle anyway. The others (the resampler's beat fields, the header
words, ``rot_inc``, :math:`\theta` and the halves of its sum, the rotator's
operands and result, ``pending_last`` and the output register) can then
differ, but each is loaded again before it is read. The only trace at the
ports is a different ``m_bb_tdata``, ``m_bb_tuser`` and ``m_bb_tlast`` while
``m_bb_tvalid`` is low, and the interface specification defines those fields
only on valid beats, in its section on the output stream.

The proof has two parts, which run against the same faulty copy.

``F13/resamp.eqy`` compares the resampler with a second copy whose ready is
``samp.ready && samp_valid && rst_n``, because the original output unit never
drives ready high outside those conditions. Its wrapper ``resamp_ports.sv``
gives the second copy that ready under the define ``READY_GATED``. Every output
toward the record queue, the ring and the control unit is compared, and so are
``samp.rec`` and ``samp.delivered``. Valid, start, last, cut and the sample are
compared as one value that is zero while valid is low and the fields plus one
on a valid beat. Ready, the beat register, ``load_start`` and the signals that
follow ready are left unmatched by name. The eight partitions that hold them
are pinned to ``abc pdr``, and the other 3,346 are proved by the SAT strategy.

``F13/out.sby`` is a miter in SymbiYosys (``out_miter.sv``) of the original
and the faulty ``enm_fe_out``. Each copy is read with ``read_slang`` in the
wrapper ``out_probe.sv``, which brings its registers out as ports, and is then
flattened and renamed, so that both can stand in one design. The two copies
get the same valid, reset and ``m_bb_tready``, and the same beat while valid is
high. While valid is low, the faulty copy takes its fields from inputs of its
own. Reset can be asserted in any cycle, and the two copies start from
independent arbitrary states. From the first reset cycle on, the miter asserts
that ready is equal in every cycle with reset released and valid high, that
``m_bb_tvalid`` is equal, and that data, user and last are equal whenever
``m_bb_tvalid`` is high. These, with the invariants below, are proved by
k-induction of depth 2 (``smtbmc bitwuzla``).

.. list-table:: Invariants of the output unit miter
   :header-rows: 1

   * - Registers of the two copies
     - Equal
   * - state, header index, ``advance``, ``rotating``, ``pending``,
       ``bb_valid``, and the rotator's run flag, iteration count and done
     - always
   * - header words, ``rot_inc``, :math:`\theta`
     - out of the idle state
   * - :math:`\theta`, ``rot_inc``, low half of the :math:`\theta` sum
     - when ``advance[0]`` is set
   * - both halves of the :math:`\theta` sum
     - when ``advance[1]`` is set
   * - rotator operands and result, ``pending_last``
     - while the rotator runs, reports done or holds a result
   * - output data, user and last
     - while ``bb_valid`` is set

The two parts together cover the two units. By the first part, the faulty
front end's resampler behaves as one driven by the faulty ready gated with
valid and reset. By the second, that gated ready equals the original ready
as long as the resampler's outputs agree. The resampler's outputs toward the
output unit are registers, so agreement up to one cycle gives equal outputs in
the next, and the two parts close by induction over the cycles. The proof
leaves out the values of ``m_bb_tdata``, ``m_bb_tuser`` and ``m_bb_tlast``
while ``m_bb_tvalid`` is low, every cycle before the first reset, and the other
units of the front end, which see the two units only through the compared
outputs.

Both parts took 3 minutes 35 seconds on two jobs, almost all of it in the eqy
proof (6 minutes of processor time), and the miter 3 seconds. The miter fails,
as it must, when ready is compared while valid is low, and it does not prove
the faults of F04 and F21 placed in the output unit instead of F13's. Comparing
data, user and last while ``m_bb_tvalid`` is low fails even without a fault,
because the output register has no reset. The eqy proof fails when the second
copy's ready is also gated with ``!samp.last``. An earlier configuration, with
the two units in one eqy proof, left the partition that holds the whole output
unit undecided after 40 minutes.

Rows not proved and not killed
------------------------------

Two rows change nothing that a test can see, and no proof on one or two
modules covers them. Both are waived, the most that the mutant rule allows.

F07 (waived) sets ``hold_valid_q`` in the ring when SAMPLE_COUNT is loaded,
where the design clears it. The only effect is that a read of the word of the
last held even sample returns that sample from the hold register instead of
from the RAM. A count load is accepted only while ENABLE is clear, and the
correlator and the resampler issue no ring read while ENABLE is clear. After
the load FILL is 0, so the ring rule keeps both readers off every word written
before it, and the next accepted sample sets ``hold_valid_q`` in both designs
alike. A stale sample (one that keeps a count of the old numbering) is accepted
like any other and also ends that window, while FILL stays at 0 until a sample
of the new numbering is accepted. No read can therefore reach the held word in
the window where the two differ. A proof would need the ring, both readers and
the control unit.

F09 (waived) resets ``op_valid_q`` of the sync unit's chunk multiplier to 1.
After reset one empty pass runs down the multiplier's pipeline and ends with a
``done`` pulse a few cycles after reset. The calculator reads ``done`` only in
its wait states, and it is held idle while ENABLE is clear. ENABLE is reset and
is high no sooner than the second cycle after reset. The calculator's first
operation follows the first sample that the correlator delivers after that,
and the correlator first measures the replica energy over at least 64 entries,
one a cycle. The empty pass has long ended by then, and the next start clears
the accumulator it touched. A proof would need the sync unit, the control unit
and the correlator.

Tests added for survivors
-------------------------

An earlier revision left nine survivors. F19 is now killed by the ring checker
in ``burst_a0``. F04 and F08 were killed by existing tests and their rows now
name them: ``queue_busy`` holds ``m_bb`` while the rotator works, which F04
needs, and ``regs_counters`` writes IRQ_STATUS and other registers while a
cause is pending, which F08 needs.

``corr_saturation`` was added for F17. It writes CARRIER with 3/8 of a turn,
plays one input beat and writes CARRIER with 0, so that the NCO phase stays at
3/8 of a turn. It then loads a replica of 1,024 entries of (-128, -128), sets
THRESHOLD to 0xFFFF, CLUSTER_SPAN to 16 and FORMAT_D0 to 64, enables detection
and plays 4,736 beats of 32,767. The ddc output saturates at -32,768 on both
rails, so a full window gives :math:`c^I = 2^{33}` and :math:`C^I` saturates at
its positive limit. Only those windows reach the threshold, and their one
arrival ages out, so the model counts one UNPAIRED. F17 turns the positive
limit into -1, no sample crosses the threshold, and the test fails on the
UNPAIRED count. The generator checks that the model counts the one UNPAIRED.

What was run
------------

Every row was first run with ``python3 scripts/mutants.py run --block fe
--all`` on three jobs, each against the test the table named then, on the RTL
as it stood before the timing changes of this revision. Eight rows survived
(F04, F05, F07, F08, F09, F13, F17 and F22). The survivors were then run
against other tests of the list, which gave the kills of F04 and F08, and F17
against the new test. The rows whose test was ``random_bursts`` (three seeds)
were run against ``multipath_rising`` and ``burst_a0``. Both kill each of them,
and the rows now name ``multipath_rising``, the shorter. A first ``make
mutants-fe-ci`` gave 26 rows as expected and four failures, F05, F07, F09 and
F13, whose expectations were set afterwards. With the table filled and on the
final RTL, ``make mutants-fe-ci`` passed on two jobs: 25 rows killed, and F05,
F07, F09, F13 and F22 listed as not run. F05 and F13 stood as survivors while
their proofs ran, and they survive ``burst_ap4`` and ``reset_mid_output``.

Release 1.0.1 changed the CORDIC's iteration, the generated table package and
the VERSION value. None of these lines holds a row, and no row's line moved,
so every row keeps its line and expectation. ``make mutants-fe-ci`` on the RTL
of release 1.0.1 passed on three jobs in about 4 minutes: 25 rows killed, and
F05, F07, F09, F13 and F22 listed as not run. The miter of F13 reads the
output unit with its CORDIC, so both parts of its proof were run again on
release 1.0.1 (``prove.py F13`` on two jobs, about 7 minutes on the loaded
machine) and both proved. The proofs of F05 and F22 were not run again,
because the modules they read (the Farrow unit and the control unit) are
unchanged.

On the RTL of this revision ``make mutants-fe-ci`` passed on three jobs in
about a minute: 25 rows killed, each by a failed check or assertion in the log
of its test, and F05, F07, F09, F13 and F22 listed as not run. F07 was also run
against ``count_load_complete``, ``count_load_waiting`` and
``count_load_sweep``, which load the count while a sample completes or waits,
and survived all three. The three proofs read the Farrow unit (F05), the
resampler and the output unit with their interfaces (F13) and the control unit
(F22), none of which changed since they were run.
