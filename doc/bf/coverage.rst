Array beamformer coverage
=========================

Line and branch coverage of the beamformer RTL, and the cover points of its
checkers, are measured by ``make coverage-bf``. The simulator of the test
target counts no coverage, so ``scripts/coverage.py`` builds the top-level
testbench (``enm_bf_tb_top`` from ``dv/bf/tb/enm_bf_tb.f``, with the bound
checkers of ``dv/bf/bind``) once in Verilator 5.052 with line and user coverage
and with the C++ compiled at ``-O2``. It then runs every test of
``dv/bf/tests/top.list`` in that build. Before each test the generator
(``dv/bf/tests/bf_gen.py``) writes the test's stimulus and the reference
model's expected outcome into the test's folder, as ``make test-bf`` does.
Each test gets the seed of its list line (``+verilator+seed+N``) and a random
initial state of every register and memory (``--x-initial unique`` and
``+verilator+rand+reset+2``). The data of the passing tests are merged by
``verilator_coverage``, and only the files under ``rtl/bf`` are counted. The
RAM wrapper ``rtl/common/enm_ram_sp.sv`` and the SRAM models are shared with
the other blocks and are left out of these figures.

The testbench and checkers build in Verilator without change, and every test
passes in both the simulator and the coverage build.

Goals
-----

.. list-table:: Coverage goals
   :header-rows: 1

   * - Measure
     - Goal
   * - lines of every unit and of the whole beamformer RTL
     - 90%
   * - branches of every unit and of the whole beamformer RTL
     - 90%
   * - cover points (``cover property`` of ``enm_bf_top_chk`` and
       ``enm_bf_flow_chk``)
     - every one hit at least once

A unit is a folder under ``rtl/bf``. The top level, the interfaces and the
packages hold no counted line. A line counts once whatever the number of
instances, and a branch is one arm of an ``if`` chain, one ``case`` item or one
side of ``?:``. An ``if`` without an ``else`` gives one branch only, so the case
in which its condition is false is not counted. ``make coverage-bf`` exits with
an error when a goal is missed, when the build or any test fails (tests in
``dv/bf/tests/known_issues.list`` excepted), when a generator run fails, or
when the data hold no beamformer line or no cover point. Its outputs are
``coverage.txt``, ``missed.txt`` and the annotated sources in the
``coverage-bf`` folder of the build.

Exclusions
----------

Exclusions are kept in ``dv/bf/coverage_exclusions.txt``, one a line, as a file,
a line or a range, and the reason. The file holds none. The beamformer RTL has
no constant function and no ``case`` default that no value reaches (the one
``default`` of ``enm_bf_control`` decodes the unmapped addresses and is reached
by ``refused_writes``).

Results
-------

The figures below were measured by ``make coverage-bf`` on four jobs with the
49 tests of ``dv/bf/tests/top.list``. Every test passed in this build.

.. list-table:: Coverage by unit
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - control
     - 184
     - 100.0%
     - 81
     - 100.0%
   * - engine
     - 113
     - 100.0%
     - 46
     - 100.0%
   * - in
     - 63
     - 100.0%
     - 31
     - 100.0%
   * - line
     - 34
     - 100.0%
     - 19
     - 100.0%
   * - meter
     - 86
     - 100.0%
     - 35
     - 100.0%
   * - out
     - 48
     - 100.0%
     - 23
     - 100.0%
   * - steer
     - 156
     - 97.4%
     - 65
     - 96.9%
   * - total
     - 684
     - 99.4%
     - 300
     - 99.3%

All 28 cover points were hit.

Cover points
------------

The cover points of the test plan that can be seen at the ports and at the
interfaces between the units are written as cover properties of the two
checkers. The table gives the tests of this run that hit each one.

.. list-table:: Cover points of the test plan
   :header-rows: 1

   * - Cover point
     - Property
     - Hit by
   * - swap delayed by a running pass
     - ``c_swap_after_pass``
     - ``br1_disable_at_swap``, ``br1_enable_before_swap`` and seven others
   * - swap while disabled in exactly c + 14,400
     - ``c_swap_disabled``
     - every test whose bring-up commits while disabled (45)
   * - write into the line abandoned by ENABLE cleared
     - ``c_write_abandoned``
     - ``br2_disable_before_pass``
   * - written frame discarded before its pass
     - ``c_frame_discarded``
     - ``br2_disable_before_pass``, ``meet_enable_clear``
   * - ENABLE set while a pass is busy
     - ``c_enable_in_pass``
     - ``br3_toggle_in_pass``, ``br7_meter``, ``random`` (seeds 105 and 111)
   * - first pass after a swap dropped
     - ``c_first_pass_dropped``
     - ``br5_swap_fifo_full``
   * - TLAST on beat 1
     - ``c_tlast_first_beat``
     - ``br6_framing``, ``random`` (seed 108)
   * - group dropped with the output FIFO full
     - ``c_drop`` (both checkers), ``c_fifo_full``
     - 14 tests, among them ``stall_drop`` and ``br5_marks``
   * - STEER read with two wait states
     - ``c_steer_read_waits``
     - ``reg_reset``, ``refused_writes``, ``reset_apb`` and four others
   * - access set up in reset, access phase crossing reset
     - ``c_setup_in_reset``, ``c_access_across_reset``
     - ``reset_apb``
   * - swap in the cycle a pass would start
     - ``c_take_after_swap``
     - ``meet_swap_in``, ``meet_swap_after``
   * - shadow write or COMMIT in the swap cycle and the cycle after
     - ``c_write_in_swap``, ``c_write_after_swap``
     - ``meet_swap_in``, ``clear_in``, ``refused_writes``, and
       ``meet_swap_after``, ``clear_after``
   * - ENABLE cleared in a pass start
     - ``c_enable_clear_at_take``
     - ``br2_disable_before_pass``, ``meet_enable_clear``
   * - pass start in the cycle of a group's last beat and one cycle after
     - ``c_take_at_group_done``, ``c_take_after_group_done``
     - ``meet_fifo``
   * - STEER read during generation
     - ``c_steer_read_pending``
     - ``meet_steer_read``, ``meet_swap_after``, ``refused_writes``

The other points of the test plan depend on events that neither checker sees
(overruns, framing errors, clips, meter latches, counter clears, refused write
rows, and the cycle of a beat within its frame). They are the early and the
missing TLAST, an overrun at a frame's first beat, the meter window restarted
by a swap and by ENABLE, the clipped sample of an enabled and of a masked beam,
each refused write, the clears around an event, the reads in and after a meter
latch cycle, a different result for every meter, ENABLE cleared one cycle
before a pass start, the first beat in W + 15 and W + 16, and an overrun and a
framing error in a pass start. For these the generator checks the model's
event log and stops when the case is not met, and the testbench compares every
beat, APB response and ``irq`` level with the model in every cycle, so each is
reached by its test, which passed.

The checkers also hold points that are not in the test plan: backpressure on
``m_beam``, a full group, a marked group, a STEER read, a ``pslverr`` answer, a
rising ``irq``, a group of one beat (``c_beam_single``) and a pass that takes a
full line (``c_fill_full``).

Lines, branches and cover points not reached
--------------------------------------------

The four lines and two branches missed in the steer unit are the two limits of
``saturate`` in ``enm_bf_steer_mac``. They cannot act on a legal input. The
largest magnitude of a Farrow tap weight over the 256 fractions and 16 taps is
1.0000143 (fraction 0, tap 7), so the rounded product with any weight from
-32,768 to 32,767 stays between -32,768 and 32,767. This was checked on the
reference model's table at the two extreme weights. The limits are kept as a
guard and left in the figures. Verilator 5.052 also counts no hit on a branch
whose body is a ``return``, so these lines would show as missed even if
reached, and the annotated counts suggest the upper limit was taken a few times
from the random initial state of the product pipeline before its first valid
word.

``c_beam_single`` is reached by ``single_beam``, which enables one beam and
then moves it by a commit, and ``c_fill_full`` by ``fill_full``, which writes
272 frames after one rise of ENABLE with the largest delays on some pairs. The
hold of the fill at 256 is the false case of an ``if`` without an ``else``, so
only this cover point shows that it runs.

Run time
--------

With four jobs ``make coverage-bf`` took 79 seconds, of which about 35 seconds
is the Verilator build. No test takes more than 5 seconds in this build.
