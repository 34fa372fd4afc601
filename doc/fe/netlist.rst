Doppler front end netlist checks
================================

The netlists of the front end are checked against its RTL in the two ways of
the HARQ block (see the Netlist checks document of the HARQ block). The
equivalence checker proves that the synthesized netlist and each routed unit
netlist compute what the RTL computes, and the simulator runs a top-level test
of the front end on the synthesized netlist from x. ``make pnr-equiv-fe`` runs
the proofs and ``make gls-fe`` the gate-level simulation, both outside CI, and
``make pnr-fe`` calls both after the layouts. Their results are written under
``build/netlist-fe``.

Equivalence
-----------

The proofs are the jobs of ``make pnr-equiv`` with the front end's top, file
list and netlists:

.. list-table:: Proofs of ``make pnr-equiv-fe``
   :header-rows: 1

   * - Link
     - Golden
     - Candidate
     - Registers
   * - synthesized
     - RTL of ``enm_fe_top`` (``rtl/enm_fe.f``), read as a flat reference
     - synthesized netlist of the whole front end, the one that layout takes
     - free: after two cycles of reset, every power-up state of the netlist
       must act as one of the RTL, with hints from a second synthesis run
   * - routed, one per unit
     - the unit module of the synthesized netlist
     - the routed netlist of that unit
     - paired one to one by name

The five SRAM macros (four in the ring, one in the correlator) are compared at
their pins. An x of the RTL is a free value that the netlist must match. A
proof passes only when the checker ends with exit 0 and its report says
equivalent. A difference, no answer within the budget of one hour, a missing
netlist or a missing report fails.

``make pnr-fe`` first copies ``rtl/`` to ``build/pnr-fe-rtl`` and writes the
time and the state of ``rtl/`` against the last commit to
``build/pnr-fe-rtl.txt``. Synthesis, the reference and the hints all read that
copy, so the proofs compare the netlist with the RTL it was built from even
when the tree changes during the run. The ``-fe`` targets of single steps read
the copy that is there, and take one only where none exists.

Gate-level simulation
---------------------

The gate-level build (``dv/fe/gls/enm_fe_gls.f``) holds the synthesized
netlist, the PDK's standard cell models without their timing, the simulation
models of the SRAM macros and the top-level testbench of the front end
(``enm_fe_tb_top``). The port checker ``enm_fe_top_chk`` stays bound to
``enm_fe_top``, because it reads ports only. The unit checkers are left out,
because they name signals inside the RTL units. Before the run, the generator
writes the test's stimulus and expected beats from the reference model, as
``make test-fe`` does, and the testbench compares every m_bb beat with them.

Every register and every macro word starts at x, so the netlist must leave
reset on its own. ``dv/fe/gls/enm_fe_gls_chk.sv`` is bound into
``enm_fe_top`` and checks, in every cycle after reset is released, that
``m_bb_tvalid``, ``s_adc_tready``, ``pready``, ``pslverr`` and ``irq`` are
known, and that ``m_bb_tuser`` and ``m_bb_tlast`` are known in every cycle in
which ``m_bb_tvalid`` is high. It prints in how many cycles each held.

``make gls-fe`` runs the tests of ``dv/fe/gls/gls.list``, then the x probe:

.. list-table:: Gate-level tests
   :header-rows: 1

   * - Test
     - What it shows at gate level
   * - burst_a0, seed 3
     - one burst without Doppler shift detected, paired, resampled and sent
       with its header, every beat equal to the model
   * - x probe
     - a copy of the netlist in which the ``irq`` register keeps its power-up
       value must fail burst_a0 on the port checker's ``irq`` check and on the
       control output check of the gate-level checker

The copy is written by ``scripts/netlist_probe.py``, which connects the data
pin of the register that drives ``irq`` to its own output. The probe passes
only when the simulation fails and its log holds both messages.

Results
-------

The figures below come from one run of ``make pnr-fe`` on the RTL of commit
4c75005, the run whose layouts the Doppler front end layout document gives:
the copy of ``rtl/``, synthesis, the seven layouts, the block timing, then the
steps of ``make pnr-equiv-fe`` and ``make gls-fe``. The synthesized netlist
has 88,862 cells.

.. list-table:: ``make pnr-equiv-fe``
   :header-rows: 1

   * - Proof
     - Outcome
     - Points compared
     - Run time
   * - synthesized
     - equivalent, 5 macros compared at their pins
     - 1,310
     - 38 s
   * - routed ``enm_fe_ddc``
     - equivalent
     - 7,179
     - 1 s
   * - routed ``enm_fe_ring``
     - equivalent
     - 2,730
     - 0 s
   * - routed ``enm_fe_corr``
     - equivalent
     - 5,659
     - 1 s
   * - routed ``enm_fe_sync``
     - equivalent
     - 21,485
     - 2 s
   * - routed ``enm_fe_resamp``
     - equivalent
     - 6,886
     - 2 s
   * - routed ``enm_fe_out``
     - equivalent
     - 1,714
     - 0 s
   * - routed ``enm_fe_control``
     - equivalent
     - 2,549
     - 0 s

Both links hold for every unit with an x of the RTL taken as a free value, so
each of the seven routed netlists is proved equal to the RTL it was built
from. Every proof ended with exit 0.

.. list-table:: ``make gls-fe``
   :header-rows: 1

   * - Run
     - Outcome
     - Cycles after reset with every control output known
     - Valid beats with ``m_bb_tuser`` and ``m_bb_tlast`` known
     - Run time
   * - burst_a0, seed 3
     - passed, 648 beats equal to the model
     - 1,796,942 of 1,796,942
     - 648 of 648
     - 183 s
   * - x probe (burst_a0 on the copy with ``irq`` held)
     - failed as required, on both checks, stopped after 100 errors
     - 0 of 45
     - none
     - 2 s

The synthesized netlist leaves reset from x with every control output known in
the first cycle after reset and in every cycle after it, and delivers the burst
bit-exact. The run times were measured while other jobs shared the machine.

Not done
--------

No gate-level run uses the routed netlists or the cells' delays. The
equivalence proofs check function only, and timing is checked by the layout's
own timing at both corners.
