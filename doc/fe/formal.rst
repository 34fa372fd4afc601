Formal proofs of the front end
==============================

The front end has two groups of SymbiYosys proofs, each property also written
as a concurrent assertion that runs in every top-level test. The record flow
proofs (``formal/fe/records_*``) show that records are neither lost nor
duplicated, keep their order and make progress within stated bounds. The ring
proofs (``formal/fe/ring_*``) show the ring rule and the modular sample-count
compares. ``make formal`` runs both after the manager's proofs, and fails on
any task that fails or is undecided.

Record flow
-----------

The record flow of the front end is proved with SymbiYosys: every record that
the sync unit pushes leaves exactly once, records leave the queue and bursts
start on ``m_bb`` in push order, and the sync unit's sequencer and a taken
record make progress within stated bounds. The counters SYNCS, BUSY and CUT are
proved against the events that report these outcomes. The harness, the property
files and the SymbiYosys script are in ``formal/fe/`` (files ``records_*``), and
each property is also written as a concurrent assertion for simulation.

Harness
~~~~~~~

The harness top ``enm_fe_records_formal`` connects the real ``enm_fe_sync``
(cluster tracking, history, record queue and sequencer), ``enm_fe_resamp`` (burst
control, ring reads and the ring rule) and ``enm_fe_out`` through their
interfaces, as ``enm_fe_top`` does. The control sizes are the full ones: a queue
of two records, a history of eight entries, 32-bit sample counts, 16-bit
sequence numbers and any burst length :math:`N` from 1 to 65,535. Nothing needs
a reduced size, because the proofs are by induction and their cost does not
grow with these widths.

Reset is asserted in the first cycle and may be asserted again in any later
cycle. Every input below is free in every cycle.

.. list-table:: Free inputs of the harness
   :header-rows: 1

   * - Input
     - Stands for
   * - ``enable``, ``cluster_span``
     - ENABLE and CLUSTER_SPAN, changing in any cycle
   * - metric stream
     - the correlator: valid, count, metric and threshold flag, with no stream
       rule assumed
   * - ring read port
     - grant and returned data valid of the ring, with no slot or latency rule
       assumed
   * - ring status
     - newest count, fill and write pulse, with no rule assumed
   * - ``m_bb_tready``
     - the demodulator

The configuration registers that only the calculator reads (format table,
DOPPLER_TOL, REPLICA_K, CARRIER and REF_RATIO) are tied to zero, because the
calculator is replaced.

Abstractions
~~~~~~~~~~~~

Three modules are replaced by stand-ins with the same name and ports, so the
real units instantiate them unchanged. Each stand-in keeps the rule of the
interface it replaces, and drives everything else from free inputs. The rule is
the only fact about the real module that the proofs use, and the bound checker
named in the table asserts it in every simulation. A property proved with the
stand-in therefore holds for every module that keeps the rule, whatever values
it computes.

.. list-table:: Stand-ins
   :header-rows: 1

   * - Module
     - Stand-in
     - Rule checked in simulation
   * - ``enm_fe_sync_calc`` (with the multiplier, CORDIC and divider in it)
     - ``op_done`` once for each ``op_start``, two or more cycles after it. In
       the ``progress`` task it comes at most 97, 301 and 165 cycles after the
       start of a span, entry and record operation. Class bounds, ageing span,
       the new entry's count and the record's class, step, start and
       :math:`N` are free, with :math:`N` not zero. The record carries the
       sequence number of the unit, and its other fields are zero.
     - ``enm_fe_sync_chk``: ``a_calc_single``, ``a_calc_owed``,
       ``a_calc_span``, ``a_calc_entry``, ``a_calc_record``, ``a_push_length``,
       and for the class flags ``a_used_rule``, ``a_span_rule`` and
       ``a_fit_used``
   * - ``enm_fe_resamp_farrow``
     - one ``done`` for each ``start`` since the last flush, at any later time,
       with a free result, and ``running`` falling at any time after a start
     - ``enm_fe_records_chk``: ``a_farrow_owed``
   * - ``enm_fe_cordic`` (the rotator of the output unit)
     - ``done`` exactly 17 cycles after ``start``, with free results
     - ``enm_fe_out_chk``: ``a_rotator_cycles``, ``a_rotator_single``

The calculator's arithmetic, the Farrow datapath and the rotator's values reach
only record fields and sample data. The record fields steer the resampler only
through the step, the start position and :math:`N`, which are free, and the
start position matters only through the ring rule, whose newest count and fill
are free as well. Because the stand-in's latency has no lower bound other than
two cycles, a change of the calculator's arithmetic leaves the proofs valid as
long as its ports stay and its operations keep the latency bounds above.

Properties
~~~~~~~~~~

Records are tracked by their sequence number. A model in ``enm_fe_records_props``
follows each record through four places: the queue, the resampler (taken, until
its start beat is passed on), the output unit (until its last ``m_bb`` beat),
and its outcome. It reads the record's sequence number and :math:`N` where the
record enters the queue, and compares them where it leaves each place. Outcomes
are seen only at the interfaces: ``ev_sync`` and ``ev_busy`` a cycle after a
push, ``ev_cut_queue`` and ``ev_cut_burst`` a cycle after the drop or cut, the
handshakes of ``enm_fe_rec_if`` and ``enm_fe_samp_if``, and the beats on
``m_bb``.

.. list-table:: Records, task ``count``
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``f_push_once``
     - the sync unit pushes at most one record for each sample it takes
   * - ``f_push_outcome``
     - every push gives exactly one of ``ev_sync`` and ``ev_busy`` in the next
       cycle, and ``ev_busy`` exactly when two records were queued and none
       left in the push's cycle; neither comes without a push
   * - ``f_join_room``
     - a record is queued only when the queue has room
   * - ``f_cut_queue_owned``
     - ``ev_cut_queue`` drops a queued record, and only after a cycle with
       ENABLE clear
   * - ``f_queue_depth``
     - the queue depth (STATUS bits 2:1) equals the number of queued records
   * - ``f_pop_member``
     - the resampler takes a record that is queued
   * - ``f_take_free``
     - the resampler takes a record only when it holds none
   * - ``f_start_owned``
     - a start beat carries the record that the resampler took
   * - ``f_beat_owned``
     - sample and cut beats come only for a record whose start beat was passed
       on and whose burst is open
   * - ``f_resamp_idle``
     - the resampler is idle (STATUS bit 7 low) only when its record has ended
   * - ``f_cut_owned``
     - every ``ev_cut_burst`` not owed to a drop cuts the open burst, once, and
       before its last beat
   * - ``f_out_room``, ``f_out_idle``
     - the output unit holds at most two records, and it is idle with
       ``m_bb_tvalid`` low exactly when it holds none
   * - ``f_bb_start_member``, ``f_bb_inside``
     - a burst starts on ``m_bb`` only between bursts and with the sequence
       number of a record that the output unit holds, and every other beat is
       inside a burst
   * - ``f_bb_length``
     - header beat 2 carries the record's :math:`N`
   * - ``f_bb_end``
     - a burst ends either with ``m_bb_tlast`` on sample :math:`N` and no cut
       event, or with the abort beat after the header and exactly one cut event

A record thus ends in exactly one of five ways: a burst in full, a cut burst
(one ``ev_cut_burst``), a drop in the resampler's check (one ``ev_cut_burst``
and no beat), a drop from the queue (one ``ev_cut_queue``) and a BUSY drop (one
``ev_busy``). Every accepted push gives one ``ev_sync``.

.. list-table:: Order, task ``order``
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``f_pop_order``
     - the resampler takes the oldest queued record
   * - ``f_bb_start_order``
     - a burst starts on ``m_bb`` with the oldest record that the output unit
       holds

A record reaches the output unit only through the resampler, which holds one
at a time, so with both assertions bursts start in push order.

.. list-table:: Counters, task ``counters``
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``f_syncs``, ``f_busy``, ``f_cut``
     - SYNCS counts ``ev_sync``, BUSY counts ``ev_busy`` and CUT counts
       ``ev_cut_queue`` plus ``ev_cut_burst``, since reset or the last
       COUNTER_CLEAR of the counter, saturating at 0xFFFF, with a clear
       winning over an event in its cycle
   * - ``f_syncs_read``, ``f_busy_read``, ``f_cut_read``
     - an APB read of the counter returns that count without ``pslverr``

The ``counters`` task runs on ``enm_fe_records_counters_formal``, which holds
``enm_fe_control`` alone with a free APB port and free event inputs. Together
with the ``count`` task it shows that SYNCS, BUSY and CUT count the outcomes
above.

.. list-table:: Progress, task ``progress``
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``f_seq_idle_bound``
     - the sequencer is idle again at most 594 cycles after the sync unit takes
       a sample
   * - ``f_ready_bound``
     - ``metric.ready`` is high again at most 595 cycles after the sync unit
       takes a sample
   * - ``f_start_bound``
     - a record that the resampler takes has its first header beat accepted on
       ``m_bb`` at most 18 cycles later, or is dropped in the resampler's
       check, while ``m_bb_tready`` is high in every cycle from the take
   * - ``f_push_start_bound``
     - a record pushed into an empty queue while the resampler is idle has its
       first header beat accepted at most 19 cycles after the push, or is
       dropped, while ``m_bb_tready`` is high

The start bound holds whether or not the burst's first sample is already in
the ring, because a sample that is not yet written does not hold back the start
beat.

Bounds
~~~~~~

The calculator's latency, from ``op_start`` to ``op_done``, follows from its
sequencer with the multiplier done :math:`n + 8` cycles after a start of
:math:`n` chunk pairs, the CORDIC 17 cycles and the divider 61 cycles after
their starts.

.. list-table:: Calculator latency
   :header-rows: 1

   * - Operation
     - Cycles
     - Derivation
   * - span
     - 97
     - 12 for each of the 8 classes (multiply start, 9 to the product, bound,
       maximum), and the done register
   * - entry
     - 232 to 301
     - 12 to the ratio product (3 chunk pairs), 1 to 9 for the candidate scan
       (one cycle per candidate tried, at most 8 first arrivals and the
       strongest), 2 for the normalizing shift, 58 for each rail of the
       half-sample values, 5 CORDIC runs of 18 cycles, 5 for the centre,
       :math:`p` and :math:`q`, 62 for the vertex division (1 when
       :math:`q \leq 0` skips it), 4 for the vertex and its correction, and
       the done register
   * - record
     - 165
     - 2 for the two refined times, 1 for :math:`\delta`, 62 for each of the
       step and :math:`a` divisions, 11 and 11 for the products
       :math:`L \cdot step` and :math:`K \cdot a`, 2 for the start sum, 13
       for the rotator product, and the done register

The sequencer spends one cycle more in each calculator step than the
operation's latency, because it starts the operation in the cycle it enters the
step. The history's pairing step takes two cycles for each entry scanned and
one for the store, and ends with its done register: at most 19 cycles with 8
entries and no fit. The ageing step takes 4 cycles.

.. list-table:: Sequencer bound after a sample taken in cycle 0
   :header-rows: 1

   * - Step
     - Entered at most in cycle
     - Cycles at most
   * - compare, update, ``sample_done``
     - 1
     - 3
   * - span
     - 4
     - 98
   * - entry
     - 102
     - 302
   * - pair
     - 404
     - 19
   * - record
     - 423
     - 166
   * - push
     - 589
     - 1
   * - age
     - 590
     - 4
   * - idle
     - 594
     -

``sample_release`` is registered with the return to idle, so the tracking
stage raises ``metric.ready`` one cycle later, in cycle 595. A sample without a
completion, and a completion that ends after the span, entry or pair step, takes
fewer cycles. The sync unit testbench saw at most 586 cycles per sample.

The start bound follows from the output unit. The resampler takes a record only
when it is idle, which is at least two cycles after the output unit accepted
the last sample of the previous burst (the burst ends in that cycle and drain
takes one more). That sample's rotation ends 17 cycles after its acceptance,
and the output unit is idle one cycle after it loads the result, so at most 16
cycles after the take. Up to eight header beats of the previous burst leave
before that, one a cycle. The start beat is in the resampler's beat register
from cycle 2 (check in cycle 1), the output unit accepts it in the cycle it is
idle, loads the first header beat in the next and hands it to ``m_bb`` in the
cycle after: cycle 18 at most. A push into an empty queue with the resampler
idle is taken one cycle later, which gives 19.

Proof
~~~~~

Every task uses k-induction in Bitwuzla with a depth of 3. The properties
alone are not inductive, so the property files hold invariants (``i_``
assertions) that relate the model to the state of the units: the queue slots
hold the model's records, the resampler's state, taken record and counters
(``issued``, ``loaded``, ``delivered``, results in flight and owed by the
interpolator) match the record it holds, and the output unit's state, header
words, header index, rotator and output register match the beats the model has
seen on ``m_bb``. For progress, the invariants bound the cycles since the take
in each sequencer, tracking, calculator and history state, and bound the
cycles until the output unit is idle by its header beats and rotation left.

The ``order`` and ``progress`` tasks take every assertion that ``count``
proves as an assumption. ``order`` runs on the same model as ``count``.
``progress`` adds only the calculator's latency bound, which removes
behaviours, so the assertions proved by ``count`` hold in its model as well.
No task assumes an assertion proved by a task that assumes its own.

.. list-table:: Tasks and results
   :header-rows: 1

   * - Task
     - Model
     - Engine
     - Checks
     - Result
     - Time (s)
   * - ``count``
     - stand-ins, free latency
     - k-induction, depth 3, Bitwuzla
     - the records properties and the ``i_`` invariants
     - proved, unbounded
     - 11
   * - ``order``
     - as ``count``
     - k-induction, depth 3, Bitwuzla
     - the order properties, taking the checks of ``count`` as assumptions
     - proved, unbounded
     - 5
   * - ``progress``
     - stand-ins, calculator latency bounded
     - k-induction, depth 3, Bitwuzla
     - the progress properties and their invariants, taking the checks of
       ``count`` as assumptions
     - proved, unbounded
     - 7
   * - ``counters``
     - ``enm_fe_control`` alone
     - k-induction, depth 3, Bitwuzla
     - the counter properties
     - proved, unbounded
     - 1

The times were measured with the tasks' SymbiYosys command lines, one after
another, on the shared 8-core machine at a load of about 20. With a simulator
build running beside them the four took 69 s together. The command of a task is
``sby -f records.sby -d DIR TASK`` in ``formal/fe``. A task that fails, is
undecided or exceeds its time-out of 600 seconds exits non-zero.

Reach task
~~~~~~~~~~

A proof by induction passes also on a model whose assumptions exclude every
behaviour, so the ``reach`` task (``make formal-fe-reach``) looks for a trace
from reset to each outcome of a record in the model of ``count``. It runs the
cover statements of ``enm_fe_records_props`` by bounded model checking in
Bitwuzla from the reset in the first cycle, to a depth of 140 cycles, and
fails if a cover statement is not reached. To shorten the search,
``records_reach_env.sv`` holds reset released after the first cycle, the
calculator's stand-in done at once, CLUSTER_SPAN at 1 and every record one
sample long. Each of these only narrows the free inputs, so every trace it
finds is a trace of the proof tasks' model.

.. list-table:: Cover statements of the reach task
   :header-rows: 1

   * - Cover
     - Outcome
   * - ``c_burst``
     - the last beat of a burst delivered in full
   * - ``c_cut_burst``
     - the abort beat of a cut burst
   * - ``c_drop_queued``
     - a queued record dropped (``ev_cut_queue``)
   * - ``c_drop_check``
     - a taken record dropped in the resampler's check
   * - ``c_busy_drop``
     - a pairing dropped on a full queue (``ev_busy``)

The task was run twice on this revision on the shared machine at a load of
about 20, first without the environment above and then with it. Both runs
reached ``c_drop_queued`` at step 60 and ``c_drop_check`` at step 61 (after 1
and 16 to 19 minutes), which shows a record pushed, queued, taken by the
resampler and dropped from reset. Neither reached ``c_burst``,
``c_cut_burst`` or ``c_busy_drop``. After step 61 the search took longer than
15 minutes without deciding the next step, and the runs were stopped. By the
cycle counts of the units, a burst needs about 90 cycles from reset and a BUSY
drop about 200, because each pairing takes two cluster completions and BUSY
needs four pairings. A run of the task with the environment in BtorMC
(``btor btormc``) reported no cover reachable up to bound 89 in 64 minutes,
not even the two that Bitwuzla reached at steps 60 and 61. That disagreement
was not resolved, and the BtorMC run is not counted. The task therefore
fails, is left out of ``make formal`` and is listed in the README's known
issues. In simulation every outcome is reached from reset by the cover
points of ``enm_fe_records_chk`` (section "Simulation").

Simulation
~~~~~~~~~~

Every property is also a concurrent assertion in a bound checker, so it is
checked in every top-level test of ``make test-fe``. The checkers keep their
own model of the queue and of the records in the resampler and output unit,
written apart from the proof's.

.. list-table:: Assertions in ``enm_fe_sync_chk`` (bound to ``enm_fe_sync``)
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``a_push_once``
     - at most one push for each sample taken
   * - ``a_busy_full``
     - a push gives ``ev_busy`` exactly when two records wait and none leaves
   * - ``a_model_depth``, ``a_pop_order``
     - the queue depth equals the model's, and the resampler takes the oldest
       record
   * - ``a_push_length``, ``a_calc_single``, ``a_calc_owed``, ``a_calc_span``,
       ``a_calc_entry``, ``a_calc_record``
     - the rules of the calculator's stand-in
   * - ``a_used_rule``, ``a_span_rule``, ``a_fit_used``
     - the class flags and ageing span that the stand-in leaves free: a class
       is in use exactly when its copied D and N are non-zero, the span is the
       largest D + tau over those classes, and no other class fits
   * - ``a_seq_idle_within``, ``a_ready_within``
     - after a sample is taken, the sequencer is idle again within 594 cycles
       and ``metric.ready`` is high within 595

.. list-table:: Assertions in ``enm_fe_out_chk`` (bound to ``enm_fe_out``)
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``a_taken_room``, ``a_beat_owned``
     - the unit holds at most two records, and takes samples and cut beats
       only for one it holds
   * - ``a_header_order``, ``a_header_length``
     - bursts leave in the order their start beats were taken, with the
       record's sequence number and :math:`N`
   * - ``a_end_owned``
     - a burst ends with the abort beat only after its cut beat was taken, and
       carries the samples taken, and otherwise ends on the sample taken with
       its last flag

.. list-table:: Assertions in ``enm_fe_records_chk`` (bound to ``enm_fe_top``)
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``a_push_outcome``, ``a_outcome_pushed``, ``a_join_room``,
       ``a_queue_drop``, ``a_queue_count``
     - as ``f_push_outcome``, ``f_join_room``, ``f_cut_queue_owned`` and
       ``f_queue_depth``
   * - ``a_pop_order``
     - as ``f_pop_order``, with :math:`N`
   * - ``a_take_free``, ``a_start_owned``, ``a_beat_owned``,
       ``a_resamp_idle``, ``a_cut_owned``
     - as the ``f_`` assertions of the same name
   * - ``a_out_room``, ``a_out_idle``, ``a_bb_start_order``, ``a_bb_length``,
       ``a_bb_end``
     - as ``f_out_room``, ``f_out_idle``, ``f_bb_start_order``,
       ``f_bb_length`` and ``f_bb_end``
   * - ``a_start_within``, ``a_push_start_within``
     - as ``f_start_bound`` and ``f_push_start_bound``
   * - ``a_farrow_owed``
     - the rule of the interpolator's stand-in
   * - ``a_syncs``, ``a_busy``, ``a_cut``
     - SYNCS, BUSY and CUT equal the outcomes counted by the model since reset
       or their clear, saturating

The cover points ``c_busy_drop``, ``c_queue_drop``, ``c_check_drop``,
``c_cut_burst`` and ``c_full_burst`` of ``enm_fe_records_chk`` show that the
tests reach each outcome of a record, in the cover report of ``make
coverage-fe``.

Planted faults
~~~~~~~~~~~~~~

Each fault below was planted in a copy of the RTL. The proof tasks were run on
the copy, and so were the top-level tests named, with the command of ``make
test-fe``. A proof that fails on a planted fault fails in its induction step,
because a depth of 3 from reset reaches none of these cases, so the proofs
give no trace from reset for them. The simulation gives one.

.. list-table:: Planted faults
   :header-rows: 1

   * - Fault
     - Proof
     - Test and simulation assertions that failed
   * - queue refuses a pairing on a full queue even when the head leaves in
       the same cycle
     - ``count`` fails (``f_push_outcome``)
     - ``sync_full_take`` (``make test-fe-sync``): no record queued where the
       model queues one, ``a_busy_full``
   * - no ``ev_cut_queue`` for a record dropped from a queue of one
     - ``count`` fails (``f_queue_depth``)
     - ``enable_queued``: ``a_model_depth``, ``a_queue_count``
   * - the queue presents its newer record when two are queued
     - ``order`` fails (``f_pop_order``), and ``count`` fails
       (``i_queue_slots``)
     - ``queue_busy``: ``a_pop_order``
   * - a record dropped in the resampler's check without ``ev_cut_burst``
     - ``count`` fails (``f_resamp_idle``)
     - ``queued_overwritten``: ``a_resamp_idle``, ``a_start_within``
   * - the abort beat without ``m_bb_tlast``
     - ``count`` fails (``i_out_count``)
     - ``stall_cut``: ``a_out_idle``
   * - the sequencer stays in push for a second cycle on odd sequence numbers
     - ``count`` fails (``i_pushed``)
     - ``burst_ap4``: ``a_push_once``
   * - the sequencer waits in the record step for a done that never comes
     - ``progress`` fails (``i_calc``)
     - ``burst_ap4``: ``a_seq_idle_within``, ``a_ready_within``
   * - the resampler holds the start beat until its first sample is fetched,
       which never happens before the burst runs
     - ``progress`` fails (``i_start_wait``)
     - ``burst_ap4``: ``a_start_within``, ``a_push_start_within``
   * - CUT does not count ``ev_cut_burst``
     - ``counters`` fails (``f_cut``)
     - ``stall_cut``: ``a_cut``

Not covered
~~~~~~~~~~~

- The calculator's arithmetic and latency, the CORDIC, the divider and the
  Farrow datapath. The proofs take their interface rules, which simulation
  checks.
- The ring and the ring rule, which the ring proofs below cover. Here the
  ring's status and read port are free, so these proofs hold for any ring
  behaviour, and the cause of a drop in the resampler's check (the first sample
  overwritten or ENABLE clear) is not checked.
- Record fields other than the sequence number and :math:`N`, and sample data.
- Whether a record waiting behind a burst starts within a bound. That wait
  depends on the burst before it, its ring data and ``m_bb``.
- The tightness of the bounds. No proof shows a run that reaches 594, 595, 18
  or 19 cycles.

Ring rule and count compares
----------------------------

The ring rule and the modular compares of sample counts are proved on the
full-size RTL of the ring, the resampler and the sync unit's history. Sample
counts are 32-bit words of the solver, not state that grows with the ring, so
no parameter is reduced. The harnesses, the stand-ins and the SymbiYosys
script are ``formal/fe/ring_*.sv`` and ``formal/fe/ring.sby``, and ``make
formal`` runs its three tasks after the manager's.

.. list-table:: Tasks of ``formal/fe/ring.sby``
   :header-rows: 1

   * - Task
     - Harness
     - RTL under proof
   * - ``rule``
     - ``enm_fe_ring_formal``
     - ``enm_fe_ring``, ``enm_fe_resamp`` (with ``enm_fe_resamp_fetch`` and
       both instances of ``enm_fe_resamp_age``)
   * - ``age``
     - ``enm_fe_ring_age_formal``
     - ``enm_fe_resamp_age``
   * - ``hist``
     - ``enm_fe_ring_hist_formal``
     - ``enm_fe_sync_hist``

Unwrapped differences
~~~~~~~~~~~~~~~~~~~~~

A compare is correct across the wrap when it gives the answer of the true,
unwrapped difference of the two times. The ``age`` and ``hist`` harnesses take
two free 64-bit times whose low 32 bits are the counts compared and whose
difference :math:`d` lies in the range of a signed 32-bit number, and assert
that the unit's result is that of :math:`d`. In the ``rule`` task the true age
of the next window sample is taken, when a record is taken, as the difference
between the newest count and the record's first sample read as signed. From
there it is followed sample by sample, one up for every sample written and one
down for every sample that enters the window, so it keeps counting past
:math:`2^{31}` where the 32-bit difference wraps.

The ring itself compares no sample counts. Its only compare on count bits is
the word address of the held even sample against a read address, and the
``rule`` task covers it at every count.

Harness of the ring rule
~~~~~~~~~~~~~~~~~~~~~~~~

``enm_fe_ring_formal`` connects the ring and the resampler as the top level
does and drives every other input from a free input. Reset is asserted in the
first cycle and may be asserted in any later cycle. A watched sample count,
chosen by the solver and fixed after the first cycle, stands for every count.
The harness follows that sample in a model of its own, with the data it was
last accepted with.

.. list-table:: States of the watched sample
   :header-rows: 1

   * - State
     - Meaning
   * - none
     - not accepted as a sample of the current numbering since reset or the
       last count load (a stale sample of that count leaves it here)
   * - held
     - accepted with an even count, in the hold register, its word not yet
       written
   * - ram
     - its word written with it
   * - lost
     - after acceptance, the hold register or the word was written with
       another sample

Two parts of the design are replaced:

* The RAM wrapper is replaced by ``ring_ram_sp.sv``, which keeps one word, at
  an address that the solver picks and the harness ties to the watched sample,
  with the wrapper's read latency of two cycles. Every other word reads a
  free value on every read. Read data reaches no control decision of the ring
  or the resampler, and the only data compared is that of the watched sample,
  whose word the model keeps exactly, so every behaviour of the real RAM is
  one of the model's.
* The Farrow interpolator is replaced by ``ring_farrow_abs.sv``, whose
  ``running``, ``done`` and ``result`` are free in every cycle. Every
  behaviour of the real interpolator is one of these, and the properties
  concern the ring, the reads, the window entry and the cut decision, not the
  value or the timing of an output.

The correlator's reads (request and address) and the output unit's ready are
free. The ddc's valid, sample, count and stale flag and the record are free
apart from the rules below. The harness states the ddc's rules on its own
record of the accepted samples and loads, not on the ring's fill or newest
count, so a ring that keeps its fill wrongly cannot narrow them.

.. list-table:: Assumptions of the ``rule`` task
   :header-rows: 1

   * - Assumption
     - Rule
   * - ``assume_stale_first``
     - a stale sample is offered only after a count load, and only until the
       first sample without the stale flag is accepted after the last load
   * - ``assume_next_count``
     - once a sample without the stale flag has been accepted since reset or
       the last count load, every accepted sample carries the count of the
       sample accepted before it plus one
   * - ``assume_load_disabled``
     - a count load comes only while ENABLE is clear and was clear in the
       cycle before
   * - ``assume_record_filled``
     - a record is taken only after a sample without the stale flag has been
       accepted since reset or the last count load
   * - ``assume_watch``
     - the watched count is constant and its word is the one the RAM model
       keeps
   * - ``assume_range``
     - while the resampler checks or runs a burst, the true age of its next
       window sample is below :math:`2^{31}` (about 24.8 hours of samples)

The range is that of the specification, which reads every difference of two
counts as a signed 32-bit number. It excludes a burst stalled on ``m_bb`` for
:math:`2^{31}` samples, after which the resampler would read its next sample
as not yet written and wait for the count to come round again.

Properties
~~~~~~~~~~

Every property is an immediate assertion in the harness.

.. list-table:: Properties of the ``rule`` task
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``f_entry_data``
     - a sample entering the interpolation window with the watched count is
       held or in its word, never lost, and carries the data it was accepted
       with
   * - ``f_read_fresh``
     - a read granted to the resampler takes the watched sample from its word
       only while the sample is held or in its word
   * - ``f_cut_lost``
     - when the resampler needs the watched sample for its window and that
       sample was written and then overwritten (true age not negative), the
       burst is cut in that cycle
   * - ``f_drop_lost``
     - a record whose first needed sample was written and then overwritten is
       dropped when it is checked
   * - ``f_window_compare``
     - while a burst is checked or runs, the window's readable and stale
       results equal :math:`0 \le a < \min(\mathit{fill}, 8160)` and
       :math:`a \ge \min(\mathit{fill}, 8160)` for the true age :math:`a`
   * - ``f_fetch_compare``
     - while a burst runs, the fetch's readable and partner results equal
       :math:`0 \le a < \min(\mathit{fill}, 8160)` and
       :math:`1 \le a < \min(\mathit{fill}, 8160)` for the true age of the
       next count to read
   * - ``f_fill_count``
     - the fill equals the number of samples accepted without the stale flag
       since reset or the last count load, saturating at 8,192
   * - ``f_stale_empty``
     - a stale sample is accepted only while the fill is 0

``f_entry_data`` and ``f_read_fresh`` are the ring rule as the specification
states it: no sample is delivered from a word already overwritten. A sample
is delivered when it enters the interpolation window, where it is used, so
the data comparison is made there and covers the ring's hold register and
its forwarding, the read pipeline and the resampler's sample buffer.
``f_cut_lost`` and ``f_drop_lost`` give the cut: the resampler never waits on
an overwritten sample and never takes the next one past it. The cut comes in
the cycle the resampler needs the sample, as the interface specification
(section "Cut bursts") defines, which can be later than the overwrite while
the interpolator works or ``m_bb`` is stalled. ``f_fill_count`` and
``f_stale_empty`` give the fill after a count load: a stale sample is written
and becomes the newest, but the fill stays 0 until the first sample of the new
numbering, so no sample of the old numbering is readable under the ring rule.

.. list-table:: Invariants of the ``rule`` task
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``i_fill_limit``
     - the fill is at most 8,192
   * - ``i_hold_newest``
     - a valid hold register holds the newest count, which is even
   * - ``i_watch_none``
     - a watched sample not accepted since the last load is at least the fill
       older than the newest
   * - ``i_watch_held``
     - a held watched sample is the newest, in the hold register with its
       data
   * - ``i_watch_ram``
     - a watched sample in its word is at most 8,191 (odd) or 8,192 (even)
       samples old, within the fill, and its half of the word holds its data
   * - ``i_watch_lost``
     - a lost watched sample is at least 8,192 samples old
   * - ``i_watch_filled``
     - once the watched sample is accepted, the fill is not zero
   * - ``i_fresh_filled``, ``i_fresh_newest``
     - the fill is not zero exactly when a sample without the stale flag has
       been accepted since reset or the last count load, and from then on the
       newest count is that of the last accepted sample
   * - ``i_quiet``, ``i_check_empty``, ``i_in_flight``
     - no read is in flight while the resampler is idle or checks a record,
       the buffer is empty in the check, and a read is in flight exactly while
       the ring's read pipeline holds it
   * - ``i_pointers``, ``i_room``, ``i_accounting``
     - the buffer pointers differ by its level, buffered and requested
       samples number at most four, and the next count to read is the next
       window sample plus those samples
   * - ``i_buffer_data``
     - each buffer entry of the watched count holds its data
   * - ``i_filled``, ``i_win_age``
     - during a burst the fill is not zero, the true age agrees with the
       32-bit age, lies in range, and the newest fetched sample is written

Count compares
~~~~~~~~~~~~~~

.. list-table:: Properties of the ``age`` and ``hist`` tasks
   :header-rows: 1

   * - Assertion
     - Statement
   * - ``f_age_written``, ``f_age_readable``, ``f_age_stale``,
       ``f_age_partner``
     - for any newest count, count and fill up to 8,192, the ring rule of
       ``enm_fe_resamp_age`` gives :math:`d \ge 0`,
       :math:`0 \le d < \min(\mathit{fill}, 8160)`,
       :math:`d \ge \min(\mathit{fill}, 8160)` and
       :math:`1 \le d < \min(\mathit{fill}, 8160)` for the true difference
       :math:`d` of newest and count
   * - ``f_pair_fit``
     - for every class, the pairing test of the history fits exactly when
       the class is used and :math:`D_c - \tau_c \le d \le D_c + \tau_c` for
       the true spacing :math:`d` of the new cluster and the entry
   * - ``f_age_out``
     - the ageing test removes the oldest entry exactly when the history is
       not empty and :math:`b - t_e > S` for the true difference

In ``hist`` the class bounds, the span, the new entries and the ageing bases
are free, and the harness keeps the two counts that the history subtracts in
the cycle it forms the difference (in halves), so the check covers the split
subtraction, its borrow and the class and span tests.

Engines and results
~~~~~~~~~~~~~~~~~~~

.. list-table:: Tasks and results
   :header-rows: 1

   * - Task
     - Engine
     - Induction length
     - Result
     - Time (s)
   * - ``rule``
     - k-induction, Bitwuzla
     - 4
     - proved, unbounded
     - 83
   * - ``age``
     - k-induction, Bitwuzla
     - 1 (combinational)
     - proved, unbounded
     - 1
   * - ``hist``
     - k-induction, Bitwuzla
     - 6
     - proved, unbounded
     - 2

The times are wall-clock seconds of each task run alone with the command
``sby -f ring.sby -d <folder> <task>`` in ``formal/fe``, on the shared 8-core
machine at a load of about 6, with the base case and the induction step of a
task on two processes. The ``rule`` task spends almost all of its time in the
last induction step, and its time varies from run to run (67 and 69 seconds
in two earlier runs at a load of about 12). With an induction length of 6 it
took 114 seconds, 88 of them processor time.

The properties were checked against faults planted in copies of the RTL,
never in the product. Each fault made its task fail.

.. list-table:: Planted faults
   :header-rows: 1

   * - Fault
     - Task
     - Failing assertion
   * - the ring never forwards the held even sample
     - ``rule``
     - ``i_buffer_data`` (induction)
   * - the resampler cuts only while its sample buffer holds the next sample
     - ``rule``
     - ``f_cut_lost`` (induction)
   * - the fetch takes the odd partner without checking that it is written
     - ``rule``
     - ``f_fetch_compare`` (induction)
   * - the ring counts stale samples in its fill
     - ``rule``
     - ``f_fill_count``, ``f_stale_empty`` and ``i_fresh_filled``, in the
       base case at step 3
   * - ``enm_fe_resamp_age`` reads every sample as written
     - ``age``
     - ``f_age_written``, ``f_age_stale``
   * - ``enm_fe_resamp_age`` drops the compare of the high bits
     - ``age``
     - ``f_age_readable``, ``f_age_stale``
   * - the history's difference ignores the borrow of the low half
     - ``hist``
     - ``f_age_out``, in the base case at step 5
   * - the same, for pairing only
     - ``hist``
     - ``f_pair_fit``, in the base case at step 5

The fault that counts stale samples was also run against two reduced copies
of the harness. Without ``f_fill_count``, ``f_stale_empty`` and
``i_fresh_filled``, ``i_watch_none`` fails in the base case at step 3. Without any ``i_`` assertion, in a bounded check of
30 cycles from reset, ``f_read_fresh`` fails at step 8, where the resampler
reads a count that no sample of the current numbering has written. The
unchanged RTL passed the same check through step 13, where the run reached
the task's time-out of 600 seconds.

A fault found only by the induction step leaves the task undecided, which
fails ``make formal`` as a counterexample does.

Simulation
~~~~~~~~~~

Each property is also a concurrent assertion in a bound checker, and every
top-level test runs them.

.. list-table:: Simulation assertions
   :header-rows: 1

   * - Checker
     - Assertion
     - Statement
   * - ``enm_fe_ring_chk``
     - ``a_resamp_rule_kept``, ``a_corr_rule_kept``
     - every half of a granted word that the ring rule allows still holds the
       sample of that count, by a record of every sample written and the
       numbering it was written in
   * - ``enm_fe_ring_chk``
     - ``a_resamp_read_data``, ``a_corr_read_data``
     - three cycles after the grant, each such half returns that sample's data
   * - ``enm_fe_ring_chk``
     - ``a_fill_load``, ``a_fill_step``, ``a_stale_empty``
     - as ``f_fill_count`` and ``f_stale_empty``
   * - ``enm_fe_ddc_chk``
     - ``a_stale_first``, ``a_count_next``
     - the rules of ``assume_stale_first`` and ``assume_next_count`` at the
       ddc's output, with the count of every sample checked against a
       numbering kept apart from the ddc's counter
   * - ``enm_fe_ddc_chk``
     - ``a_stale_completion``, ``a_stale_load``, ``a_stale_stable``
     - ``bb.stale`` is set exactly for a sample that completes in the cycle
       of a count load or waits on the output when one comes, and is
       otherwise stable while the sample waits
   * - ``enm_fe_resamp_chk``
     - ``a_entry_data``
     - a sample enters the window with the count and data that the ring
       returned for it
   * - ``enm_fe_resamp_chk``
     - ``a_window_age``, ``a_fetch_age``
     - the window's and the fetch's compares equal those of the true age
   * - ``enm_fe_resamp_chk``
     - ``a_cut_overwritten``, ``a_drop_overwritten``
     - a burst that needs an overwritten sample is cut in that cycle and in
       the cut state in the next, and a record whose first sample is
       overwritten is dropped with a CUT event
   * - ``enm_fe_resamp_chk``
     - ``a_cut_prompt``
     - after a cut, at most one sample beat, the one in the beat register,
       precedes the cut beat
   * - ``enm_fe_sync_hist_chk``
     - ``a_entry_time``, ``a_pair_fit``, ``a_age_out``
     - the history's entries follow their unwrapped times, and the pairing and
       ageing compares equal those of the true differences

The assertions were run in every top-level test of ``dv/fe/tests/top.list``
(``make test-fe``) and failed none. Each was also seen to fail on a fault
planted in a copy of the RTL, in the test named.

.. list-table:: Planted faults in simulation
   :header-rows: 1

   * - Fault
     - Test
     - Failing assertion
   * - the second sample of a word read in pairs is taken from the even half
     - ``burst_ap4``
     - ``a_entry_data``
   * - ``enm_fe_resamp_age`` reads every sample as written
     - ``layout_ahead``
     - ``a_window_age``
   * - the fetch takes the odd partner without checking that it is written
     - ``layout_ahead``
     - ``a_fetch_age``
   * - the resampler cuts only while its sample buffer is empty
     - ``stall_cut``
     - ``a_cut_overwritten``
   * - a record is dropped only when ENABLE is clear
     - ``queued_overwritten``
     - ``a_drop_overwritten``
   * - a cut keeps the resampler running and takes stale samples
     - ``stall_cut``
     - ``a_cut_prompt``
   * - the newest count is one ahead of the sample written
     - ``burst_ap4``
     - ``a_corr_rule_kept``, ``a_corr_read_data``
   * - the ring forwards the held even sample to the correlator only
     - ``layout_ahead``
     - ``a_resamp_read_data``
   * - the ring never forwards the held even sample
     - ``burst_ap4``
     - ``a_corr_read_data``
   * - the history's difference ignores the borrow of the low half
     - ``count_wrap``
     - ``a_age_out``
   * - the same, for pairing only
     - ``count_wrap``
     - ``a_pair_fit``
   * - the history stores every new entry in its first place
     - ``history_full``
     - ``a_entry_time``
   * - flush is low in the idle state
     - ``burst_ap4``
     - ``a_flush_hold``, ``a_flush_after_reset``
   * - the ring counts stale samples in its fill
     - ``count_load_complete``, ``count_load_waiting``
     - ``a_fill_step``, ``a_next_count``
   * - the ddc does not mark a sample completed in the cycle of a load
     - ``count_load_complete``
     - ``a_stale_completion``, ``a_next_count``
   * - the ddc does not mark a sample that waits on its output at a load
     - ``count_load_waiting``
     - ``a_stale_load``, ``a_next_count``
   * - the ddc gives the loaded count to the sample completed in the cycle of
       the load
     - ``count_load_complete``
     - ``a_count_next``

``a_stale_empty``, ``a_stale_first`` and ``a_stale_stable`` were not seen to
fail. The ddc holds one sample at a time, so a fault of the stale flag alone
breaks ``a_stale_completion`` or ``a_stale_load`` first, and a stale sample
can follow a sample of the new numbering only if the ddc reorders its output.

``a_resamp_rule_kept`` was not seen to fail. It is the correlator's
``a_corr_rule_kept`` applied to the resampler's address, and a fault in the
ring's newest count or margin breaks detection first, so the resampler
issues no read. Two faults that widen the margin of 8,160 (to 8,191 and 8,200)
did not lead the resampler to read an overwritten sample in ``stall_cut`` or
``queued_overwritten``.

Not covered
~~~~~~~~~~~

* The correlator's use of the ring rule. Its reads are free in the ``rule``
  task, and the simulation assertions check only that what the rule allows
  it is still in the ring.
* Compares of sample counts outside the ring, the resampler and the history,
  such as the open cluster's span in the sync unit.
* Differences outside the signed 32-bit range, where the specification reads
  every difference modulo :math:`2^{32}` and the true answer is not given.
* The ddc's numbering and its stale flag. The ``rule`` task assumes their
  rules, and ``enm_fe_ddc_chk`` asserts them in every top-level test. The
  assumption allows any number of stale samples after a load, where the ddc
  gives at most one.
