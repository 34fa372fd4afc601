Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs. Each
row is a one-line fault in the RTL, and it is applied only to a copy of the tree
under ``build/``. The product never contains a mutant and has no switch that
selects one. A row names the file and line, the old and new text, the test that
must catch the fault, whether continuous integration runs it (``ci``) and the
expected outcome (``expect``).

Drawing the rows
----------------

The rows were drawn once by ``scripts/mutants.py draw`` and are not drawn again.
The candidates are the lines of the seven units (ingest, sbm, viterbi, list,
feedback, transmit and control) that hold an operator of the fault list, with
declarations, comments, assertions and reset conditions left out. A line that
names a control signal (a state, valid, ready, start, last, error or similar
name) is a control line and every other line is a data line. Each pool is put
in order once by ``shuf`` with a fixed random source, made from the string
``enamel-harq-mutants``, so the draw can be repeated exactly. Half of the rows
(15) come from control lines and half from data lines. Every unit gets one row
of each kind first where it has a line for one, and no unit gets more than its
share plus one. The first operator of the list that applies to the line makes
the fault (for example ``&&`` becomes ``||``, ``1'b0`` becomes ``1'b1``, ``>``
becomes ``>=``).

A row stays in the table for good. Only a row whose line is gone or whose fault
does not build is removed. The runner finds a row's line by its text, taking
the match nearest to the recorded line number, so edits elsewhere in the file
do not move the fault.

Running a row
-------------

A single row is run with::

   python3 scripts/mutants.py run --ids M05 --sim-cmd '<simulation command>' --build build/mutants

The simulation command is the template of the simulator in ``tools/``. The
runner copies ``rtl/``, ``dv/`` and ``scripts/`` to ``build/mutants/<id>``,
replaces the row's line there and runs the row's test through
``scripts/run_tests.py`` with the seed and plusargs of its test list. The
mutant is killed when the test fails by its own checks or by the testbench's
cycle watchdog. A build error or a wall-clock time-out is reported as such and
is never a kill.

``make mutants-ci`` runs the rows marked ``ci`` and ``make mutants`` runs every
row. Rows whose expectation is ``equivalent`` or ``waived`` are listed as not
run, and they are simulated only when named with ``--ids``. The run fails when
a row expected to be killed survives, when a row proved equivalent is killed,
or when a row ends in a build error, a missing line or a time-out.

Equivalence proofs
------------------

A fault that cannot change any output is proved equivalent with eqy on the
smallest module that holds its line. The configuration of each such row is
``dv/mutants/eqy/<id>/equiv.eqy``, and it is run with::

   python3 dv/mutants/eqy/prove.py M11 M27 M30

The script copies ``rtl/`` to ``build/eqy/<id>``, applies the row's fault to the
copy and runs eqy with the unchanged RTL as gold and the copy as gate. Both are
read by Yosys through ``read_slang`` in a wrapper that gives the module flat
ports (``ingest_ports.sv``, ``sbm_ports.sv``). The SRAM tiles are black boxes,
which are the same in gold and gate. Reset is an ordinary input, so traces with
and without reset are covered.

Equivalence of the partitions whose logic is unchanged is shown by the sat
strategy. Every partition that holds the changed logic is pinned to the sby
strategy (SMT k-induction with yices, with X propagation, so that the gold
design starts from an unknown state and its unknown outputs are not compared).
The sat strategy was seen to pass a partition whose register reset value
differs, where a bounded run finds the difference, so a changed register is
never left to it. For a reset value, the changed register and the nets that
connect it to its reader are left unmatched, so that the proof sees the
register together with the condition under which it is read. ``prove.py``
fails when eqy does not prove every partition, when a pinned partition does not
exist, or when a partition that holds an unmatched register was not pinned or
did not pass its pinned strategy. On eight cores M27 takes under a minute and
M11 and M30 about five minutes each.

Each configuration was checked against a fault that does change the outputs.
The M27 configuration fails when the limit of the compare is lowered by one.
The M11 configuration fails when the reset value of ``combine_start_q`` is
changed instead, and the M30 configuration fails when that change is made
together with the M30 fault.

Outcomes
--------

.. list-table:: Outcome of every row
   :header-rows: 1

   * - Row
     - Unit
     - Kind
     - Outcome
     - Test or reason
   * - M01
     - transmit
     - control
     - killed
     - ``tx_ready_after_valid``
   * - M02
     - sbm
     - control
     - killed
     - ``harq_restart``
   * - M03
     - viterbi
     - control
     - killed
     - ``dec_noisy_mixed``
   * - M04
     - feedback
     - control
     - killed
     - ``list_rank``
   * - M05
     - control
     - control
     - killed
     - ``regs_read_only``
   * - M06
     - ingest
     - control
     - killed
     - ``random_clean``
   * - M07
     - list
     - control
     - killed
     - ``dec_noisy_mixed``
   * - M08
     - sbm
     - control
     - killed
     - ``harq_stale_buffer`` (``harq_chase`` also kills it)
   * - M09
     - transmit
     - control
     - killed
     - ``tx_loopback``
   * - M10
     - feedback
     - control
     - killed
     - ``mpay_stall``
   * - M11
     - sbm
     - control
     - equivalent
     - reset value of ``combine_first_q``, see below
   * - M12
     - feedback
     - control
     - killed
     - ``random_clean``
   * - M13
     - feedback
     - control
     - killed
     - ``mpay_stall``
   * - M14
     - transmit
     - control
     - killed
     - ``tx_errors``
   * - M15
     - viterbi
     - control
     - killed
     - ``dec_noisy_stall``
   * - M16
     - viterbi
     - data
     - killed
     - ``dec_noisy_mixed``
   * - M17
     - sbm
     - data
     - killed
     - ``harq_erased``
   * - M18
     - ingest
     - data
     - killed
     - ``tx_loopback``
   * - M19
     - list
     - data
     - killed
     - ``dec_noisy_mixed``
   * - M20
     - feedback
     - data
     - killed
     - ``mpay_stall``
   * - M21
     - transmit
     - data
     - killed
     - ``tx_errors``
   * - M22
     - control
     - data
     - killed
     - ``regs``
   * - M23
     - viterbi
     - data
     - killed
     - ``dec_noisy_mixed``
   * - M24
     - viterbi
     - data
     - killed
     - ``dec_noisy_mixed``
   * - M25
     - viterbi
     - data
     - killed
     - ``dec_noisy_mixed``
   * - M26
     - ingest
     - data
     - killed
     - ``malformed``
   * - M27
     - ingest
     - data
     - equivalent
     - saturation compare at the limit, see below
   * - M28
     - list
     - data
     - killed
     - ``dec_noisy_mixed``
   * - M29
     - list
     - data
     - killed
     - ``dec_noisy_mixed``
   * - M30
     - sbm
     - data
     - equivalent
     - reset value of ``cur_bank_q``, see below

Tests of the ``dec_`` family are in the decoder testbench and the others are in
the top-level testbench. No row is waived.

Rows not killed by a test
-------------------------

M11 changes the reset value of ``combine_first_q`` in ``enm_sbm``. The register
is loaded on every cycle out of reset, and the combine unit reads it only in a
cycle in which ``combine_start_q`` is high. That register is cleared by the same
reset and is low in the first cycle after it, so the reset value is never used.
The proof leaves ``combine_first_q`` and ``combine_start_q`` unmatched.

M27 changes the saturation compare of the LLR scaling in ``enm_ingest`` from
``>`` to ``>=``. When the rounded magnitude equals ``LlrMax`` both arms of the
select give ``LlrMax``, so the output is the same for every input. The proof is
combinational.

M30 changes the reset value of ``cur_bank_q`` in ``enm_sbm``. The register is
read only when a combine starts, and a combine starts only for a burst that has
passed through the three stages of the rule pipeline after being issued. Issue
loads ``cur_bank_q`` in the same cycle, so the reset value is never used. The
proof leaves ``cur_bank_q``, ``combine_start_q``, the issue word and the three
pipeline stages unmatched.

Tests added for survivors
-------------------------

``regs_read_only`` writes all ones and all zeros to every read-only register
(VERSION, POOL, MALFORMED, TX_ERROR, NOTICE_LOST and two link counters) after a
late burst has made some counters non-zero. Every write must complete with
``pslverr`` and leave the value unchanged.

``tx_ready_after_valid`` drives ``m_mod_tready`` high only in the cycle after
``m_mod_tvalid`` was seen high without a transfer, which AXI4-Stream allows. A
source must not wait for ``tready`` before it asserts ``tvalid``, so the design
sends a loaded frame and then its other four increments. M01 loads the output
register only when it is empty and ``tready`` is high, so no beat is ever
offered and the test reports the increment as pending.

``harq_stale_buffer`` sends a frame whose increment 0 is junk and whose later
increments are clean until it is delivered, then sends a second frame with
another payload to the same process, which receives the same buffer. Its later
increments are noisy (Es/N0 3 dB). The first arrival of each increment must
overwrite what the buffer holds, which is the random power-up contents of the
memory in the first frame and the old frame's words in the second. The
scoreboard compares every decision with the reference model, which starts
every buffer from zero.

``harq_chase`` draws two noisy copies of increment 0 until, by the reference
decoder, neither decodes alone and their saturated sum does. It sends both and
expects NACK and then ACK, which holds only when the repeat is added to the
first copy.
