Coverage
========

Line and branch coverage of the RTL, and the cover points of the test plan, are
measured by ``make coverage``. The simulator of the test target counts no
coverage, so ``scripts/coverage.py`` builds the top-level testbench
(``enm_tb_top`` from ``dv/tb/enm_tb.f``, with the C reference model) once in
Verilator 5.052 with line and user coverage, and runs every test of
``dv/tests/top.list`` in that build. Each test gets its own seed
(``+verilator+seed+N``, where N is the seed of the list), its plusargs, and a
random initial state of every register and memory (``--x-initial unique`` and
``+verilator+rand+reset+2``). The data of the passing tests are merged by
``verilator_coverage`` and only files under ``rtl/`` are counted.

Goals
-----

.. list-table:: Coverage goals
   :header-rows: 1

   * - Measure
     - Goal
   * - lines of every unit and of the whole RTL
     - 90%
   * - branches of every unit and of the whole RTL
     - 90%
   * - cover points (``cover property`` and covergroup bins)
     - every one hit at least once

A unit is a folder under ``rtl/``. ``make coverage`` exits with an error when a
goal is missed, when the build or any test fails (tests in
``dv/tests/known_issues.list`` excepted), or when the data hold no RTL lines or
no cover points. ``make coverage-report`` prints the same report and does not
fail on a missed goal. A failing test adds nothing to the merged data.

Counting
--------

A line counts once, whatever the number of instances of its module, and is
covered when a statement block that contains it has run in at least one passing
test. Verilator places its points on statement blocks and branches, so lines
without a point (declarations, and continuous assignments without ``?:``) are
not counted.

A branch is one arm of an ``if`` or ``else if`` chain (an absent ``else``
included), one item of a ``case`` (``default`` included) or one side of a
``?:`` operator.

The outputs in ``build/coverage`` are the report (``coverage.txt``), the list of
every line, branch and cover bin that was never reached (``missed.txt``) and the
annotated sources (``annotated/``).

Exclusions
----------

Exclusions are kept in ``dv/coverage_exclusions.txt``, one a line, as a file, a
line or a range of lines, and the reason. An excluded line leaves both the line
and the branch counts. The script notes an excluded line that was covered and an
exclusion that matches no point, so that the list follows the RTL.

.. list-table:: Exclusions
   :header-rows: 1

   * - Kind of code
     - Files
     - Reason
   * - constant functions that build tables
     - ``enm_ingest``, ``enm_sbm_combine``, ``enm_vit_acs``, ``enm_vit_fetch``
     - they run only at elaboration, to compute ``localparam`` tables
   * - ``default`` of a case whose items name all four values of its 2-bit
       selector
     - ``enm_ingest`` (bank state), ``enm_sbm_rules`` (table operation)
     - no value of the selector reaches it
   * - ``default`` of a state case
     - ``enm_list``, ``enm_tx_encoder``, ``enm_tx_readout``, ``enm_vit_core``
     - the state register is reset and only ever written with named states, so
       only an unused encoding leads there

Results
-------

The figures below were measured by ``make coverage`` with the 63 tests of
``dv/tests/top.list``, in the run of ``.ci/run`` on a clean clone on eight
cores. Every test passed in this build.

.. list-table:: Coverage by unit
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - common
     - 13
     - 100.0%
     - 6
     - 100.0%
   * - control
     - 135
     - 100.0%
     - 58
     - 100.0%
   * - feedback
     - 194
     - 100.0%
     - 75
     - 100.0%
   * - ingest
     - 179
     - 100.0%
     - 97
     - 99.0%
   * - list
     - 189
     - 100.0%
     - 67
     - 97.0%
   * - sbm
     - 497
     - 98.4%
     - 180
     - 97.8%
   * - transmit
     - 312
     - 100.0%
     - 144
     - 100.0%
   * - viterbi
     - 360
     - 100.0%
     - 178
     - 100.0%
   * - total
     - 1,879
     - 99.6%
     - 805
     - 99.1%

All 113 cover bins of the test plan's covergroups were hit. The lines and
branches that no test reaches are the word steps of one to three words in the
combine stage, an erased first transmission with a maximum count of one, the
list extension waiting for an idle trace, and one held-bank choice in ingest.
