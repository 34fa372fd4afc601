Front end coverage
==================

Line and branch coverage of the front end RTL, and the cover points of its
checkers, are measured by ``make coverage-fe``. The simulator of the test
target counts no coverage, so ``scripts/coverage.py`` builds the top-level
testbench (``enm_fe_tb_top`` from ``dv/fe/tb/enm_fe_tb.f``, with the bound
checkers) once in Verilator 5.052 with line and user coverage and with the C++
compiled at ``-O2``. It then runs every test of ``dv/fe/tests/top.list`` in that
build. Before each test the generator writes the test's stimulus and expected
outcomes from the reference model into the test's folder (``--prepare``), as
``make test-fe`` does. Each test gets the seed of its list line
(``+verilator+seed+N``) and a random initial state of every register and memory
(``--x-initial unique`` and ``+verilator+rand+reset+2``). The data of the
passing tests are merged by ``verilator_coverage``, and only the files under
``rtl/fe`` are counted. The RAM wrapper ``rtl/common/enm_ram_sp.sv`` is shared
with the HARQ block and is left out of these figures.

Goals
-----

.. list-table:: Coverage goals
   :header-rows: 1

   * - Measure
     - Goal
   * - lines of every unit and of the whole front end RTL
     - 90%
   * - branches of every unit and of the whole front end RTL
     - 90%
   * - cover points (``cover property`` of the port checker and the unit checkers)
     - every one hit at least once

A unit is a folder under ``rtl/fe``. The counting rules (a line counts once
whatever the number of instances, a branch is one arm of an ``if`` chain, one
``case`` item or one side of ``?:``) and the outputs (``coverage.txt``,
``missed.txt`` and the annotated sources) are those of ``make coverage``,
described in the Coverage document. ``make coverage-fe`` exits with an error
when a goal is missed, when the build or any test fails (tests in
``dv/fe/tests/known_issues.list`` excepted), when a generator run fails, or when
the data hold no front end line or no cover point.

Exclusions
----------

Exclusions are kept in ``dv/fe/coverage_exclusions.txt``, one a line, as a file,
a line or a range, and the reason. They follow the line numbers of the RTL, and
the script notes an exclusion that matches no point or covers a line that was
reached.

.. list-table:: Exclusions
   :header-rows: 1

   * - Kind of code
     - Files
     - Reason
   * - constant function that builds a table
     - ``enm_fe_resamp_farrow`` (``lane_table``)
     - it runs only at elaboration, to compute a ``localparam``
   * - ``default`` of a case whose items name all four values of its 2-bit
       selector
     - ``enm_fe_sync_track``
     - no value of the selector reaches it
   * - ``default`` of a state case
     - ``enm_fe_corr``, ``enm_fe_out``, ``enm_fe_resamp``,
       ``enm_fe_resamp_farrow`` (Horner state), ``enm_fe_sync``,
       ``enm_fe_sync_calc``, ``enm_fe_sync_hist``
     - the state register is reset and only ever written with named states, so
       only an unused encoding leads there
   * - ``default`` of the field case of a format register write
     - ``enm_fe_control``
     - field 3 of a class is unmapped, so its write is refused before the case

Results
-------

The figures below were measured by ``make coverage-fe`` with the 65 tests of
``dv/fe/tests/top.list``, in the run of ``.ci/run`` on a clean clone on eight
cores. Every test passed in this build, and no exclusion was noted as unused
or covered.

.. list-table:: Coverage by unit
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - common
     - 99
     - 100.0%
     - 47
     - 100.0%
   * - control
     - 149
     - 100.0%
     - 91
     - 100.0%
   * - corr
     - 331
     - 98.8%
     - 132
     - 98.5%
   * - ddc
     - 183
     - 98.9%
     - 68
     - 98.5%
   * - out
     - 97
     - 95.9%
     - 48
     - 95.8%
   * - resamp
     - 299
     - 98.7%
     - 149
     - 98.7%
   * - ring
     - 60
     - 100.0%
     - 22
     - 100.0%
   * - sync
     - 788
     - 99.5%
     - 410
     - 99.5%
   * - total
     - 2,006
     - 99.1%
     - 967
     - 99.1%

All 20 cover points were hit. Seven are the port checker's (backpressure on
``m_bb``, a cut beat, a full burst, a reset during a burst, an APB access
whose setup phase fell in reset, a ``pslverr`` answer and a rising ``irq``),
six the unit checkers' (output stall, overrun and a stale sample taken by the
ring in the ddc, a full record queue, BUSY and a full history in the sync
unit), one the history checker's (a
pairing across the count's wrap) and five the record checker's (a BUSY drop, a
queued record dropped, a record dropped at its first check, a cut burst and a
full burst) and one the wait checker's (a wait of the ring on the correlator
longer than half the replica, reached by ``corr_wait``). The scenario points of the test plan are reached by the tests it names,
which all passed.

Three tests were added for branches that no test reached. ``multipath_many``
sends one burst over a weak first path, below REF_RATIO of the strongest, and
eleven later paths, so the reference scan passes over the first candidate and
the candidate store fills. ``saturated_pair`` pairs two saturated plateaus of
the correlation (see ``corr_saturation`` in the Front end mutants document),
whose arrival equals the sample after it, so the vertex is clamped half a
sample late. ``saturated_flat_pair``, added in release 1.0.1, pairs two
plateaus whose arrival and both neighbours are equal after the normalizing
shift, so the magnitudes of the half-sample grid are all equal and the
fraction of the arrival time is 0. ``corr_saturation`` also reaches the
positive limit of the correlation.

Lines and branches not reached
------------------------------

The lines and branches that stay in ``missed.txt`` are of two kinds.

The saturating functions (``saturate`` in ``enm_fe_corr_metric`` and
``enm_fe_resamp_farrow``, ``round_rotated`` in ``enm_fe_out`` and ``round_sat``
in ``enm_fe_ddc_filter``) end each branch with ``return``. Verilator 5.052
counts no hit on a branch whose body is a ``return``, so these 14 lines and 7
branches count as missed in the figures above although the tests reach them.
The in-range branch of ``round_sat`` runs for every filter output. The counts
of the branches around them show the positive limit of the correlation reached
218 times (``corr_saturation`` and ``saturated_pair``), that of the rotator 11
times and that of the interpolator twice. They are left in the figures rather than excluded.

In the sync unit the refinement skips the vertex division when the
denominator :math:`q` is zero or negative (one branch of ``enm_fe_sync_calc``).
The reference arrival is a local maximum of the metric, so only equal
magnitudes around it lead there. ``saturated_flat_pair`` reaches it at the top
level, and the sync unit testbench in ``sync_plateau``. The saturation of the
half-sample values in ``enm_fe_sync_refine`` (``round_half``, two lines and one
branch) cannot act, because the normalizing shift keeps every component below
:math:`2^{16}`, and is left in the figures as a guard. The right shift of a
correlation of :math:`2^{16}` or more in the same module ends its branch with
``return`` and so counts as missed, as above.

Run time
--------

In the run of ``.ci/run`` on eight cores, ``make coverage-fe`` took about 15
minutes, of which about 1 minute is the Verilator build. The tests are bound by
the longest ones in this build, ``clear_cut`` (7 minutes) and ``clear_busy``
(5.5 minutes), which run a burst six times to place a clear in each cycle
around its event. On release 1.0.1, with three jobs on the shared machine at a
load of about 20, the tests took about 55 minutes of wall time in two parts,
and the longest were ``target_cycles`` (17 minutes), ``clear_cut`` and
``burst_default`` (10 minutes each).
