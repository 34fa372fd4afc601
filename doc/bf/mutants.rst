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

Every row below is a deliberate test bug, applied only to a copy of the RTL.

.. list-table:: Outcome of every row
   :header-rows: 1

   * - Row
     - Unit
     - Line
     - Kind
     - Outcome
     - Test or proof
   * - B01
     - meter
     - 164
     - control
     - killed
     - ``br7_meter``
   * - B02
     - control
     - 154
     - control
     - killed
     - ``refused_writes``
   * - B03
     - steer
     - 228
     - control
     - killed
     - ``steered``
   * - B04
     - in
     - 70
     - control
     - killed
     - ``br6_framing``
   * - B05
     - engine
     - 304
     - control
     - killed
     - ``steered``
   * - B06
     - line
     - 21
     - control
     - killed
     - ``steered``
   * - B07
     - out
     - 151
     - control
     - killed
     - ``stall_drop``
   * - B08
     - meter
     - 158
     - control
     - killed
     - ``br7_meter``
   * - B09
     - control
     - 155
     - control
     - killed
     - ``refused_writes``
   * - B10
     - meter
     - 220
     - control
     - equivalent
     - ``B10/meter.eqy``, ``B10/control_env.sby``
   * - B11
     - control
     - 156
     - control
     - killed
     - ``refused_writes``
   * - B12
     - control
     - 153
     - control
     - killed
     - ``refused_writes``
   * - B13
     - steer
     - 293
     - control
     - killed
     - ``steered``
   * - B14
     - in
     - 96
     - control
     - killed
     - ``br4_overrun``
   * - B15
     - in
     - 78
     - control
     - killed
     - ``br6_framing``
   * - B16
     - control
     - 146
     - data
     - killed
     - ``refused_writes``
   * - B17
     - engine
     - 61
     - data
     - killed
     - ``steered``
   * - B18
     - in
     - 89
     - data
     - equivalent
     - ``B18/in.sby``, ``B18/control_env.sby``
   * - B19
     - line
     - 28
     - data
     - killed
     - ``steered``
   * - B20
     - steer
     - 49
     - data
     - equivalent
     - ``B20/steer.sby``
   * - B21
     - meter
     - 92
     - data
     - waived
     - survives ``meter_channels``, see below
   * - B22
     - out
     - 135
     - data
     - killed
     - ``stall_drop``
   * - B23
     - control
     - 176
     - data
     - killed
     - ``refused_writes``
   * - B24
     - control
     - 143
     - data
     - equivalent
     - ``B24/equiv.eqy``
   * - B25
     - control
     - 178
     - data
     - killed
     - ``br4_overrun``
   * - B26
     - engine
     - 70
     - data
     - killed
     - ``steered``
   * - B27
     - in
     - 127
     - data
     - killed
     - ``br6_framing``
   * - B28
     - in
     - 120
     - data
     - equivalent
     - ``B28/in.sby``, ``B28/control_env.sby``
   * - B29
     - in
     - 141
     - data
     - equivalent
     - ``B29/equiv.eqy``
   * - B30
     - engine
     - 243
     - data
     - killed
     - ``steered``

Every killing test is in the top-level list. B14 and B25 were first listed
against ``br6_framing`` and ``refused_writes``, which they survive, and now name
``br4_overrun``, the shortest test of the list that kills them (38,795 cycles).
Every row is marked ``ci``. ``make mutants-bf-ci`` runs the 23 rows expected to
be killed and lists the six equivalent rows and the waived row as not run.
A kill was taken as real only when the test failed by the comparison with the
reference model, by a bound checker or by the watchdog.

Equivalence proofs
------------------

The configurations of the six equivalent rows are in
``dv/bf/mutants/eqy/<row>/``. ``dv/bf/mutants/eqy/prove.py`` takes the proof
steps of the front end: it copies ``rtl/`` to the build folder, applies the
row's fault to the copy and runs every eqy (``.eqy``) and SymbiYosys (``.sby``)
configuration of the row, with the unchanged RTL as gold and the copy as gate.
A row is equivalent only when every configuration proves. An eqy run passes
only on a full equivalence proof, and a SymbiYosys run only on a finished
k-induction proof, never on a bounded check. The proofs are run outside CI
with::

   python3 dv/bf/mutants/eqy/prove.py B10 B18 B20 B24 B28 B29 --build build/eqy-bf --jobs 3

Each unit is read through ``read_slang`` in a wrapper with flat ports
(``in_probe.sv``, ``control_ports.sv``, ``meter_ports.sv``,
``steer_probe.sv``). The miters (``in_miter.sv``, ``steer_miter.sv``) hold a
gold and a gate copy, each flattened and renamed, started in the same state and
driven by the same inputs.

B24 computes the steering pair index from ``paddr + RegSteerBase`` in place of
``paddr - RegSteerBase``. The index is bits 8 to 2 of the 12-bit sum, and the
base (0x400) only changes bit 10, so the index is the same for every address.
eqy proves ``enm_bf_control`` equivalent, and the partition of ``steer_pair`` is
also pinned to the SMT strategy.

B29 decrements the head pointer of the frame buffers instead of incrementing
it. The pointer is one bit wide, so both give its inverse. eqy proves
``enm_bf_in`` equivalent.

B10 widens the meter's select test from ``meter_sel < 24`` to
``meter_sel <= 24``. The control unit forwards ``meter_value`` to ``prdata``
only in the access phase of a meter read, and ``meter_sel`` reaches nothing
else in the meter. ``B10/control_env.sby`` proves by k-induction on
``enm_bf_control`` that the select is below 24 whenever the decoded meter read
is held (``read_meter_q``), because the select is loaded in the same setup
phase from an address inside the meter range (0x100 to 0x15F).
``B10/meter.eqy`` then proves ``enm_bf_meter`` equivalent in a wrapper that
maps every select of 24 or more to 0. The select nets inside the wrapper are left
unmatched, so that the limit reaches the partition of ``selected``, which is
pinned to the SMT strategy.

B18 sets ``skip_q`` in every cycle with ENABLE low, where the design clears it.
The value is read only with ENABLE high, and in the first cycle with ENABLE
high after a low one ``enable_rise`` is set, which makes both copies skip and
load the same value. B28 resets ``writing_q`` to 1. In the cycle after reset
``channel_q`` is 0, so the line write channel is 0 in both copies, and ENABLE
is low, so no write starts and ``writing_q`` is cleared. Both rows use the
miter ``in_miter.sv`` of two ``enm_bf_in`` copies. It assumes the two
properties of ENABLE above and asserts that every output and every register
but ``skip_q`` and ``writing_q`` is equal in every cycle, ``skip_q`` in every
cycle after one with ENABLE high, and ``writing_q`` in every cycle that does not
follow a reset cycle.
``control_env.sby`` proves both assumptions on ``enm_bf_control`` from the
first reset on: ENABLE is low after a reset cycle, and it rises only together
with ``enable_rise``. The miter fails, as it must, on the fault of B14.

B20 resets the steering unit's ``running_q`` to 1. Its only reader is
``pass_left = running_q && pass_age != 0``, and ``pass_left`` is read only by
the swap. ``B20/steer.sby`` is a miter of two ``enm_bf_steer`` copies that
proves by k-induction that ``pass_left`` and ``pass_age`` are equal in every
cycle, because after any clock edge a nonzero age means ``running_q`` is 1 in
both copies. The rest of the unit is the same logic in both copies and sees
the same inputs and the same ``pass_left``, so its outputs are equal. The SRAM
tiles are read as empty boxes, which the proof of ``pass_left`` does not need.

Waived row
----------

B21 (waived) commits channel ``age + 1`` in place of ``age - 1``. The channel
index and the sample both come from ``commit_channel``, so every channel is
still squared into its own sum, and only the order of the 16 commits after a
take changes. The order matters only if ``pending_q`` is written between the
take and the last commit. A line write needs ``pass.running`` low, and the
engine holds it high for the 512 cycles of the pass, whatever ENABLE does. No
test can see the fault. A proof needs the sums of the two copies tied through
squares computed at different cycles, which k-induction does not find without
an invariant that holds the squarer, and the meter, the receiver and the
engine together.

Tests added for survivors
-------------------------

``meter_channels`` was added for B21. It plays noise of a different level on
every channel (500 times the channel number plus one, RMS) with eight distinct
bearings and reads every METER_CHAN and METER_BEAM result after each of the
first two latches, against the reference model. It passes on the RTL and does
not kill B21, for the reason above.
