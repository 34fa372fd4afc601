Array beamformer mutants
========================

The table ``dv/bf/mutants/mutants.tsv`` holds 30 deliberate test bugs in the
beamformer RTL. Each row is a one-line fault that is applied only to a copy of
the tree under the build folder, so the product never contains a mutant and
has no switch that selects one. A row names the file and line, the old and new
text, the test that must catch the fault, whether continuous integration runs
it (``ci``), the expected outcome (``expect``), which is ``killed``,
``equivalent``, ``waived`` or ``survived``, and for a row that is not killed
the reason (``reason``).

Drawing the rows
----------------

The rows are drawn once, on the complete RTL and before any run, with::

   python3 scripts/mutants.py draw --block bf

The candidates are the lines of the seven units under ``rtl/bf`` (in, line,
steer, engine, out, meter and control) that hold one of the script's fault
operators. A line whose text names a control word (a state, valid, ready,
pending, take, swap, last and the like) is a control line, and every other
line is a data line. Half of the 30 rows are drawn from the control lines and
half from the data lines. Within each half every unit first gets one row where
it has a line for one, and no unit gets more than its share plus one. The
pools are put in order by ``shuf`` with a fixed random source made from the
string ``enamel-bf-mutants``, and the rows are numbered B01 to B30. The first
operator that applies to a drawn line gives its fault. Rows are never drawn
again. A row leaves the table only when its line is gone or its fault does not
build, and a later draw only adds rows.

A row's test is written as ``bf:<name>``, where ``<name>`` is a test of the
top-level list ``dv/bf/tests/top.list``, run with that list's seed. The draw
gives each unit a default test (``br6_framing`` for in, ``steered`` for line,
steer and engine, ``stall_drop`` for out, ``br7_meter`` for meter and
``refused_writes`` for control), which is replaced by the shortest test of the
list that kills the row.

Running the rows
----------------

A single row is run with::

   python3 scripts/mutants.py run --block bf --ids B04 --sim-cmd '<simulation command>' --build build/mutants-bf

The runner copies ``rtl/``, ``dv/`` and ``scripts/`` to a folder of the row,
replaces the row's line there, writes the stimulus of the row's test with the
generator and runs that one test through ``scripts/run_tests.py``. The line is
found by its text, taking the match nearest to the recorded line number. A
mutant is killed when its test fails by the comparison with the reference
model, by a bound checker or by the testbench's cycle watchdog. A build error,
a generator error or a wall-clock time-out is reported as such and is never a
kill.

``make mutants-bf-ci`` runs every row marked ``ci``. Rows expected
``equivalent`` or ``waived`` are listed as not run, and a row expected to
survive is run and must survive. The target fails when a row expected to be
killed survives, when a row proved equivalent is killed, or when a row ends in
a build error, a missing line or a time-out.

Survivors
---------

A row that survives its test gets a new or changed test that kills it, or a
proof that the fault cannot change any output (``equivalent``). At most two
rows may be waived, each with the reason why no test can see the fault and no
proof on one or two modules covers it.

Outcomes
--------

The outcome table gives one line per row, in the order of the table, with the
columns Row, Unit, Kind (control or data), Outcome (killed, equivalent,
waived or survived) and Test or reason (the killing test, or a short reason
with its full text in a section below). It is filled in after the first run
on the complete RTL.
