Netlist checks
==============

Every netlist of the block is checked against the RTL in two ways. The
equivalence checker proves that the synthesized netlist and each routed unit
netlist compute what the RTL computes, and the simulator runs top-level tests on
the synthesized netlist with the testbench of the RTL. Both steps run outside
CI: ``make pnr-equiv`` for the proofs and ``make gls`` for the gate-level
simulation. ``make pnr`` calls both after the layouts. The tools that run each
step are named in the Tools document of the tool folder, which also holds the
commands.

Equivalence
-----------

The routed units are proved equal to the RTL by a chain of two links, and each
link is a proof of its own.

.. list-table:: Proofs of ``make pnr-equiv``
   :header-rows: 1

   * - Link
     - Golden
     - Candidate
     - Registers
   * - synthesized
     - RTL of ``enm_harq_top`` (``rtl/enm_harq.f``), read as a flat reference
     - synthesized netlist of the whole design, the one that layout takes
     - free: after two cycles of reset, every power-up state of the netlist
       must act as one of the RTL
   * - routed, one per unit
     - the unit module of the synthesized netlist
     - the routed netlist of that unit
     - paired one to one by name, equal from the first cycle

The RTL reference is written by the synthesis tool's reference writer from the
same file list as synthesis. It is flat, RAMs of 4,096 bits or less are flops
in it as in the netlist, and it holds the 23 SRAM macros as cells of their
Liberty files. A macro has no function in its Liberty file, so the checker
takes every macro as a black box with the ports of that file: its outputs are
free inputs of both designs, and every pin that drives it is compared. An x of
the RTL is a free value, and the netlist must match the RTL whatever that value
is. A proof that passes therefore also shows that no x of the RTL reaches a
compare point or a register.

The manager's rules read the received mask of a process with the increment
number of a burst. The number has three bits and the mask five, and the rules
read the mask through a one-hot decode of the number, so that a number above 4
reads as not received and the read never leaves the mask. Earlier revisions
indexed the mask with the number directly, and the reference held an x for the
numbers 5 to 7. Ingest never passes such a number, but nothing in the manager
bounded it, and the checker found a difference at the manager's
``combine_first_q`` for that read unless it took an x of the RTL as a
don't-care.

Synthesis removes 264 of the 23,905 register bits of the RTL (bits that nothing
reads, constant bits and duplicates), so the registers of the synthesized link
cannot be paired one to one. The link uses hints that the checker reads from a
second synthesis run of the same script, which writes the design at its inner
stages and the fate of every register. With the hints, registers that
synthesis kept in place are paired with their RTL registers, and only those
that it moved, merged or removed are searched for. The hints only guide the
search. The checker trusts nothing in them, so they cannot turn a difference
into a pass.

The routed link compares two netlists with the same ports. Layout adds buffers,
hold delay cells and the clock tree, and resizes gates, but it keeps every
register, so the registers are paired and the proof is combinational between
them. The routed netlists hold no fill, tap or decap cells.

A unit is not proved directly against its own RTL module. The unit modules of
the synthesized netlist no longer have the ports of the RTL: port bits that the
unit never reads are removed, constants that the top drives into a unit are
folded into it, and constants and nets that units share reach a unit through
new ports (``_port0_`` and on). A unit module is therefore equal to its RTL only
in the place where the top puts it, and the checker refuses a direct comparison
on the ports that do not match. The synthesized link proves every unit in its
place, and the routed link carries that proof to the routed unit.

A proof passes only when the checker ends with exit 0 and its report says
equivalent. A difference, a refused input, no answer within the time budget
(``EQ_BUDGET``, one hour by default), a missing netlist or a missing report is a
failure. ``make pnr-equiv`` runs every proof it can, writes one line for each
to ``build/netlist/equiv/summary.txt`` and fails if any proof failed. It reads
the RTL of the working tree, so the synthesized netlist must come from the same
RTL (``make synth`` after every RTL change).

Gate-level simulation
---------------------

The gate-level build (``dv/gls/enm_gls.f``) holds the synthesized netlist, the
standard cell models of the PDK (``libs.ref/sg13g2_stdcell/verilog``) without
their timing, the simulation models of the SRAM macros (``dv/macro_models/``),
the reference models and the top-level testbench. The RTL packages and the
stream interface are read for the testbench's types only. The bound checkers of
``dv/bind/`` are left out, because they name signals inside the RTL units. The
assertions of ``enm_tb_top`` on the ports stay.

Every register and every macro word starts at x, so the netlist must leave reset
on its own. The RTL tests instead start from a random state drawn from the seed.
``dv/gls/enm_gls_chk.sv`` is bound into ``enm_harq_top`` and checks, in every
cycle after reset is released, that none of the control outputs is x or z:
``s_llr_tready``, ``s_pay_tready``, ``m_mod_tvalid``, ``m_pay_tvalid``,
``pready``, ``pslverr`` and ``irq``. The testbench's own check of unknown
handshake outputs covers the same outputs but ``pready`` and ``pslverr``. The
testbench checks ``pslverr`` only in the last cycle of an access and never
checks ``pready`` for x.

``make gls`` runs the tests of ``dv/gls/gls.list`` with the seeds of the
top-level list, then the x probe:

.. list-table:: Gate-level tests
   :header-rows: 1

   * - Test
     - What it shows at gate level
   * - smoke
     - one clean frame decoded and acknowledged
   * - harq_chase
     - a NACK after the first copy of increment 0, then an ACK after a second
       copy of the same increment is chase-combined with the first
   * - x probe
     - a copy of the netlist in which the ``irq`` register (``irq_q``) keeps
       its power-up value must fail smoke on both checks of unknown outputs

The probe shows that both checks run in the gate-level build and fail on an x.
The copy is written by ``scripts/netlist_probe.py``, which connects the data pin
of the register to its own output. The probe passes only when the simulation
fails and its log holds both messages.

Results
-------

The first layout round came from a synthesized netlist (120,724 cells) written
from an earlier state of the RTL than release 1.0. The proofs of that layout
round were run one job at a time with the jobs of ``make pnr-equiv``, on the
reference written from the same RTL as that netlist.

.. list-table:: Equivalence of the layout round (jobs of ``make pnr-equiv``)
   :header-rows: 1

   * - Proof
     - Outcome
     - Points compared
     - Run time
   * - synthesized
     - equivalent, 23 macros compared at their pins
     - 5,501
     - 105 s
   * - routed ``enm_sbm``
     - equivalent, 11 macros compared at their pins
     - 10,971
     - 11 s
   * - routed ``enm_vit_core``
     - equivalent, 7 macros compared at their pins
     - 22,333
     - 21 s
   * - routed ``enm_transmit``
     - equivalent, 1 macro compared at its pins
     - 14,988
     - 14 s
   * - routed ``enm_list``
     - equivalent
     - 15,721
     - 13 s
   * - routed ``enm_feedback``
     - equivalent
     - 11,152
     - 7 s
   * - routed ``enm_ingest``
     - equivalent, 4 macros compared at their pins
     - 1,065
     - 1 s
   * - routed ``enm_control``
     - equivalent
     - 512
     - 2 s

Both links hold for every unit of that round, so each of the seven routed
netlists is proved equal to the RTL that it was built from. The compare points
of the synthesized link are the 107 output bits and the 5,394 macro input pins.
The registers of that link are matched by the proof, not compared as points.

Three earlier jobs on the same netlist did not pass. All three took an x of
the RTL as a value that the netlist must match. The first named no reset and the
second held the reset for two cycles. Both searched every register and ended
without an answer (exit 2) when their budgets of 1,800 s and 3,600 s ran out.
The third limited the search to moved registers and found the difference at
``combine_first_q`` described above (exit 2, 104 s).

On release 1.0, ``make pnr`` was run end to end on a clean copy: a new
synthesis of the RTL (119,883 cells), the seven layouts of the Layout document,
then ``make pnr-equiv`` on that netlist and its routed units, and ``make gls``.

.. list-table:: ``make pnr-equiv`` on release 1.0
   :header-rows: 1

   * - Proof
     - Outcome
     - Points compared
     - Run time
   * - synthesized
     - equivalent, 23 macros compared at their pins
     - 5,501
     - 140 s
   * - routed ``enm_sbm``
     - equivalent
     - 10,974
     - 3 s
   * - routed ``enm_vit_core``
     - equivalent
     - 22,333
     - 8 s
   * - routed ``enm_transmit``
     - equivalent
     - 14,988
     - 4 s
   * - routed ``enm_list``
     - equivalent
     - 15,721
     - 6 s
   * - routed ``enm_feedback``
     - equivalent
     - 11,218
     - 5 s
   * - routed ``enm_ingest``
     - equivalent
     - 1,059
     - 1 s
   * - routed ``enm_control``
     - equivalent
     - 512
     - 1 s

Both links hold for every unit, so each routed netlist of release 1.0 is
proved equal to its RTL. These proofs took an x of the RTL as a don't-care.

Each link was also run once on a copy of its candidate with one NAND gate
changed into an AND gate: a gate of the routed ingest netlist for the routed
link, and a gate of the control unit's register write decode in the
synthesized netlist for the synthesized link. Both ended not equivalent (exit
1), in 1 s and 69 s. These probes are not part of ``make pnr-equiv``.

.. list-table:: ``make gls`` on release 1.0
   :header-rows: 1

   * - Run
     - Outcome
     - Decisions
     - Cycles after reset with every control output known
     - Run time
   * - smoke, seed 1
     - passed
     - ACK 1
     - 11,772 of 11,772
     - 39 s
   * - harq_chase, seed 31
     - passed
     - NACK 1, then ACK 1
     - 29,799 of 29,799
     - 105 s
   * - x probe (smoke on the copy with ``irq_q`` held)
     - failed as required, on both checks
     - ACK 1
     - 0 of 11,772
     - 18 s

The synthesized netlist leaves reset from x with every control output known in
the first cycle after reset and in every cycle after it. ``make gls`` also
passed on the netlist of the first layout round. The run times above were
measured on a loaded machine.

The seven routed netlists of the layout round, put in place of their modules
in the synthesized netlist of that round by a one-off edit, also passed both
tests with ``make gls-tests`` and ``GLS_NETLIST`` set to the result: smoke in
38 s and harq_chase in 90 s, with every control output known in every cycle
after reset. ``make gls`` does not build that netlist itself. No gate-level run
checks timing, since the cell models run without their delays.

Release 1.0.1 changes the manager's read of the received mask and the control
unit's APB access after reset, and the reference proof no longer takes an x of
the RTL as a don't-care. The steps of ``make pnr`` were run one at a time on a
copy of the tree at this revision: ``make synth`` (120,493 cells, setup slack
+0.82 ns at the slow corner), the seven layouts, ``make layout-block``,
``make layout-report``, ``make pnr-equiv`` and ``make gls``.

.. list-table:: ``make pnr-equiv`` on release 1.0.1
   :header-rows: 1

   * - Proof
     - Outcome
     - Points compared
     - Run time
   * - synthesized
     - equivalent, 23 macros compared at their pins
     - 5,501
     - 112 s
   * - routed ``enm_sbm``
     - equivalent
     - 10,974
     - 2 s
   * - routed ``enm_vit_core``
     - equivalent
     - 22,333
     - 4 s
   * - routed ``enm_transmit``
     - equivalent
     - 14,988
     - 3 s
   * - routed ``enm_list``
     - equivalent
     - 15,721
     - 4 s
   * - routed ``enm_feedback``
     - equivalent
     - 11,218
     - 4 s
   * - routed ``enm_ingest``
     - equivalent
     - 1,059
     - 1 s
   * - routed ``enm_control``
     - equivalent
     - 515
     - 1 s

Both links hold for every unit with x of the RTL taken as a free value, so
the RTL of this revision has no x that reaches a compare point, and each
routed netlist is proved equal to it. The same synthesized-link job, run on
the RTL of release 1.0 and a new synthesis of it, ended without an answer
(exit 2, 173 s) and named the manager's ``combine_first_q`` as the point that
differs.

``make gls`` passed on the synthesized netlist of this revision: smoke in 22 s
with every control output known in 11,772 of 11,772 cycles after reset,
harq_chase in 33 s with 29,799 of 29,799, and the x probe failed smoke on both
checks as required.
