Sync unit
=========

The sync unit (``enm_fe_sync``) takes one correlator result per processed
sample from ``enm_fe_metric_if``, groups the samples above the threshold into
clusters, keeps the last 8 completed clusters in a history and pairs each new
cluster with the earliest history entry whose spacing fits a format class. A
pair gives a sync record, which waits in a queue of two for the resampler on
``enm_fe_rec_if``. The rules are those of the front end arithmetic, sections
"Clusters and arrivals" and "Pairing", and of the interface specification,
sections "Detection", "Errors and corner cases" and "When registers take
effect". The unit reproduces the bit-exact model of the front end on every
record field.

The unit works on one sample at a time. It takes a sample, updates the open
cluster and its candidates, completes the cluster when its span has ended,
ages the history and only then takes the next sample. A completion holds
``metric.ready`` low for at most 595 cycles, so the correlator and the ring
wait behind it. One completion can happen at most every CLUSTER_SPAN samples
(8 or more), and every sample has 3,840 cycles of budget, so the stall never
reaches the input FIFO.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``metric``
     - ``enm_fe_metric_if.sink``
     - count, :math:`C^I`, :math:`C^Q`, :math:`M`, :math:`E_w` and the
       threshold flag of each processed sample
   * - ``rec``
     - ``enm_fe_rec_if.source``
     - head of the record queue
   * - ``ctrl``
     - ``enm_fe_ctrl_if.sync``
     - ENABLE, CARRIER, DOPPLER_TOL, REPLICA_K, CLUSTER_SPAN, REF_RATIO, the
       format table in, the STATUS fields and four event pulses out

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Contents
   * - ``enm_fe_sync_track``
     - sample pipeline, arrivals, open cluster, candidate store
   * - ``enm_fe_sync_calc``
     - sequencer of the arithmetic, tolerances and ageing span, reference
       choice and record arithmetic, with the CORDIC, the divider and the
       multiplier
   * - ``enm_fe_sync_refine``
     - refinement datapath: normalizing shift, half-sample values, the five
       magnitudes, vertex and fraction correction, driven by the state of the
       calculator
   * - ``enm_fe_sync_mul``
     - serial multiplier of 16 x 16-bit partial products, each from four
       8 x 8 quarters
   * - ``enm_fe_sync_hist``
     - history of 8 entries, pairing scan, storage, ageing
   * - ``enm_fe_sync_queue``
     - record queue of 2, BUSY drops, cut on ENABLE clear
   * - ``enm_fe_sync``
     - register copy, sequencer, sequence number

Sample pipeline
---------------

A sample is registered when it is taken. In the next cycle the unit compares
:math:`M(n)` with :math:`M(n-1)`, and :math:`M(n-1)` with the strongest
arrival so far. In the third cycle sample :math:`n - 1` is found to be an
arrival when it is above the threshold, rose from :math:`M(n-2)` (a flag kept
from the previous sample) and :math:`M(n) \leq M(n-1)`. The unit keeps
:math:`C^I, C^Q` of samples :math:`n - 1` and :math:`n - 2`, so an arrival
goes to the candidate store with the correlation at :math:`t - 1`, :math:`t`
and :math:`t + 1`, its metric, its energy and its count. Before the first
sample of a detection the metric and correlation are zero, so the first
sample can be an arrival with :math:`C(t - 1) = 0`.

The open cluster is held as its start count and the number of samples left
until its end, loaded with CLUSTER_SPAN - 1 when a sample above the threshold
opens it. A sample that finds no sample left is sample :math:`\mathit{end} +
1`. If its metric is larger than that of the end sample the cluster grows by
one sample, and otherwise the cluster completes, and the sample opens a new
cluster when it is above the threshold. The arrival found in the same cycle
belongs to the completing cluster. A count compare is not needed because the
correlator delivers consecutive counts, which the bound checker asserts.

The candidate store has 9 slots. Slots 0 to 7 take the first 8 arrivals in
order, and slot 8 takes an arrival whose metric is strictly larger than the
one it holds, so it keeps the earliest of equal strongest arrivals. Each slot
holds 218 bits. The store is cleared at the end of each completion.

Completion
----------

The sequencer in ``enm_fe_sync`` runs the steps below for a completed
cluster. The first sample after ENABLE is set runs the span step alone. The
refinement belongs to the entry step, so every completed cluster with an
arrival is refined once. A record takes :math:`T_1` from the paired history
entry and :math:`T_2` from the new cluster's entry, which the calculator holds
through the pair step. The new entry is stored only when it pairs with
nothing, after the oldest entry of a full history has left, so the scan always
sees the full history.

.. list-table:: Completion steps
   :header-rows: 1

   * - Step
     - Work
     - Cycles
   * - span
     - for each class, :math:`\tau_c`, :math:`D_c - \tau_c`, :math:`D_c +
       \tau_c` and whether it is in use, and the ageing span :math:`S`
     - 98
   * - entry
     - REF_RATIO times :math:`M_{max}`, scan of the candidates for the
       reference arrival, refinement of its time
     - 233 to 302
   * - pair
     - history scan from the oldest entry, then pairing or storage
     - 3 to 19
   * - record
     - refined times, step, :math:`a`, start and rot
     - 166
   * - push
     - queue or BUSY drop, sequence number
     - 1
   * - age
     - ageing of the history
     - 4

A step that uses the calculator takes one cycle more than the calculator's
latency from ``op_start`` to ``op_done``, which is 97 cycles for the span,
232 to 301 for the entry and 165 for the record. The entry latency is made up
of 12 cycles to the ratio product, 1 to 9 for the candidate scan (one cycle
for each candidate tried, at most 8 first arrivals and the strongest), 2 for
the normalizing shift, 58 for each rail of the half-sample values (five
products of 11 cycles, then 3 to add the last one, take its carry and round),
five CORDIC runs of 18 cycles, 5 for the centre, :math:`p` and :math:`q`, 62
for the vertex division, 4 for the vertex and its correction, and the done
register. An entry whose denominator :math:`q` is not positive skips the
division and takes 1 cycle instead of 62. The record latency is 2 cycles for the two
refined times, 1 for :math:`\delta`, 62 for each of the step and :math:`a`
divisions, 11 for each of the products :math:`L \cdot \mathit{step}` and
:math:`K \cdot a`, 2 for the start sum, 13 for the rotator product and the
done register.

A cluster with no arrival is discarded after the span step, and a cluster
that pairs with nothing is stored in the pair step. Every sample ends with the
age step, with or without a completion. Clearing ENABLE returns the sequencer
to idle in the next cycle and a push needs ENABLE, so a completion in progress
ends with no history write, record or count. The sequencer is
idle again at most 594 cycles after it takes a sample, and ``metric.ready`` is
high again at most 595 cycles after it. The bound takes the longest calculator
operations above, a pairing step of 19 cycles with 8 entries and no fit, and
the ageing step of 4, and it is proved in the front end's formal proofs
(section "Bounds"). The longest sample seen in the sync unit testbench (make
target ``test-fe-sync``, which prints it) took 586 cycles. A sample without a
completion takes 9 cycles.

The completion of the second chirp's cluster lies on the path of the header.
The test ``target_cycles`` of ``make test-fe`` measured 1,713 cycles from the
input sample that completes that cluster to the first header beat on
``m_bb``, against the limit of 8,000.

The step counts vary only with the number of candidates tried, the number of
history entries scanned (two cycles each) and the skipped division.

Copied registers
----------------

In the cycle the sequencer receives a completed cluster (the decision cycle)
the unit copies the format table, DOPPLER_TOL, REPLICA_K, CARRIER and
REF_RATIO, and the whole completion uses the copy. The classes in use, the
ageing span and the :math:`N` of a record therefore all come from one copy of
the table. The same copy is taken for the first sample after ENABLE is set,
which gives the ageing span of the detection start. CLUSTER_SPAN is read when
a cluster opens. A register write in the cycles of a completion therefore
reaches the next completion only.

History, pairing and ageing
---------------------------

The history holds up to 8 entries, oldest first, in flops. An entry holds the
reference time (32 bits), the fraction :math:`f` (17 bits, signed),
:math:`M_{max}` (36 bits) and :math:`E_w` (42 bits) of the reference arrival,
127 bits in all. The span step leaves
:math:`D_c - \tau_c` and :math:`D_c + \tau_c` of the 8 classes in registers
of 14 bits, with a flag that marks the class in use. A class is in use when
both :math:`D_c` and :math:`N_c` of the copy are non-zero. A class not in use
fits no spacing and has no part in the ageing span, which is the largest
:math:`D_c + \tau_c` of the classes in use, or 0 when there is none. A class
whose :math:`D` is written before its :math:`N` (which resets to 0 for
classes 1 to 7) is therefore ignored until its :math:`N` is written, and a
record never has an :math:`N` of 0.

The pairing scan takes one entry in two cycles. The first forms :math:`d =
t_{new} - t_e` modulo :math:`2^{32}`, the second tests the classes in use at
once and picks the lowest fitting class. A negative :math:`d` or one of
:math:`2^{14}` or more fits no class. The first entry with a fitting class
pairs, and the history count is set to that entry's index, which removes it
and every later entry without counting. When no entry fits, the new entry is
stored, and with 8 entries held the oldest leaves first with an
``ev_unpaired`` pulse.

After each sample, and after its completion, the ageing step forms :math:`b
- t_e` for the oldest entry, with :math:`b` the start of the open cluster or
:math:`n + 1`, and removes that entry with an ``ev_unpaired`` pulse when the
difference, read as signed, is larger than :math:`S`. At most one entry leaves
per sample, and the eviction of a full history and the ageing of the same
sample give their pulses in different cycles.

Refinement
----------

The entry step refines the reference arrival in ``enm_fe_sync_refine``, a
datapath that follows the state of the calculator. It loads :math:`C(t-1)`,
:math:`C(t)` and :math:`C(t+1)` of each candidate tried by the scan, so it
holds those of the reference arrival when the scan ends. The next cycle ORs
the magnitudes of the six components, whose highest set bit is that of the
largest one, and the cycle after shifts all six in place, left by :math:`s`,
or arithmetically right by :math:`-s` when the largest magnitude is
:math:`2^{16}` or more.

:math:`H_{+}` and :math:`H_{-}` take ten products on the shared multiplier,
five for each rail in the order :math:`h_1 C(t)`, :math:`h_0 C(t-1)`,
:math:`h_2 C(t-1)`, :math:`h_2 C(t+1)`, :math:`h_0 C(t+1)`. The first is
added to both sums, :math:`H_{+}` takes the second and fourth, and
:math:`H_{-}` the third and fifth. Each sum has 36 bits, held as 18-bit halves
with the carry between them registered, and starts a rail at the rounding
half :math:`2^{14}`. A product is registered with the gate of its side in the
cycle it is done, added in the next cycle and its carry taken in the one
after, so both adders of a sum take registers only. The rounded and saturated
values of a rail are registered once the carry of its last product is in.

The CORDIC then gives the five magnitudes in the order :math:`C(t-1)`,
:math:`H_{-}`, :math:`C(t)`, :math:`H_{+}`, :math:`C(t+1)`. Two compares
registered in one cycle choose the centre, the three magnitudes around it are
selected in the next, :math:`p` and :math:`2B_j - B_{j-1}` are formed in the
third, :math:`|p|`, the sign of :math:`p` and the low half of :math:`q` with
its borrow in the fourth, and the high half of :math:`q` in the fifth, which
also registers :math:`q` as the divisor.
The divider gives :math:`v`. When :math:`q` is not positive the division is
skipped and :math:`v` is set in its start cycle, 0 at the centre and
:math:`2^{14}` beside it. The vertex :math:`u`, the table row
:math:`|u| \gg 9` with the sign of :math:`u`, the correction from
``FractionCorrection`` and :math:`f` follow in a register each. The fraction
stays in the refinement's register, which is the entry's field until the next
entry step, and is copied into the history when the entry is stored.

Record arithmetic
-----------------

Every division goes through one ``enm_fe_divider`` (61 cycles) and every
product through ``enm_fe_sync_mul``. The divider is a restoring divider in
radix 4. Each step of two cycles subtracts one, two and three times the
divisor from the trial value :math:`4r` plus two numerator bits, the low
halves in the first cycle and the high halves in the second, and keeps the
largest multiple that fits, so the 60 quotient bits take 60 cycles. The
divider adds the divisor to its double in its start cycle, so the calculator
registers each divisor in the state before the start.

The multiplier takes the magnitudes of its operands and multiplies 16-bit
chunks of them, one pair a cycle. A pair passes four registered stages: the
two chunks, their four 8 x 8 quarters, the 32-bit partial product (the outer
quarters side by side plus the inner two), and the partial product shifted
to its place. The places are added modulo :math:`2^{60}` into three 20-bit
segments, each of which takes the carry of the one below a cycle late, so
the sum settles two cycles after the last partial product. When the operand
signs differ the sum starts at :math:`-1` and is inverted at the end, since
:math:`-s = \lnot(s - 1)`, so no adder follows the sum. A product of
:math:`n` chunk pairs is done :math:`n + 8` cycles after its start. Only the
low 60 bits of a product are kept, which covers every use.

.. list-table:: Divisions and products of a completion
   :header-rows: 1

   * - Value
     - Operation
   * - :math:`H_{-}`, :math:`H_{+}` (entry)
     - 10 products of an 18-bit correlation rail and a 16-bit coefficient,
       signed, 2 partial products each (:math:`h_1 C(t)` serves both)
   * - vertex offset :math:`v` (entry)
     - :math:`|p| \cdot 2^{15} / q`, skipped when :math:`q \leq 0`, clamped
       to :math:`2^{14}`
   * - step
     - :math:`\delta \cdot 2^{14} / D`, low 32 bits
   * - :math:`a`
     - :math:`D \cdot 2^{46} / \delta - 2^{30}`, low 32 bits
   * - :math:`L \cdot \mathit{step}`
     - 2 partial products
   * - :math:`K \cdot a`
     - 2 partial products, signed
   * - :math:`\mathrm{CARRIER} \cdot (\mathit{step} - 2^{30})`
     - 4 partial products, signed, bits 59:28 give rot
   * - :math:`\mathrm{REF\_RATIO} \cdot M_{max}`
     - 3 partial products
   * - :math:`D_c \cdot \mathrm{DOPPLER\_TOL}`
     - 1 partial product, for each class

The five magnitudes of an entry come from the shared ``enm_fe_cordic`` in
vectoring mode with 18-bit inputs, one run of 17 cycles each. The correction
is a lookup in the design script's table ``FractionCorrection`` and one add or
subtract, so it needs no multiplier. Every other step adds or compares once
per cycle, so no path holds more than one multiply or one wide add. The wide
adds are split. The start position is summed in 24-bit halves with the carry
registered. Its base :math:`T_1` and first addend are loaded with the product
:math:`K \cdot a`, so each of its three steps adds two registers and the
registered carry, and the third, in the cycle that starts the product for
rot, adds zero to take the last carry. A refined time :math:`T = t \cdot
2^{16} + f` takes :math:`t - 1` for a negative :math:`f` from halves
registered in the first cycle of the record step. :math:`\delta` is formed in
23-bit halves, the low one with the refined times and the high one a cycle
later with the registered borrow. The pairing difference starts from the
entry's count and the choice of the later time, both registered in the state
before, and is registered as a low half with its borrow and an upper half for
either borrow, so the borrow picks the upper half in the compare cycle. A
carry between halves inside one cycle is not used, because synthesis joins
such halves into one ripple adder.

Record queue
------------

The queue holds two records, and its head drives ``rec`` while ENABLE is set.
A record is queued with an ``ev_sync`` pulse. A pairing that finds two
records queued is dropped with an ``ev_busy`` pulse, unless the resampler
takes the head in the same cycle, which makes room for it. The sequence
number advances with every pairing, dropped or not, and keeps its value when
ENABLE is cleared.

.. list-table:: Status and events
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``queue_depth``
     - records queued, STATUS bits 2:1
   * - ``hist_count``
     - history entries, STATUS bits 6:3
   * - ``ev_sync``
     - a record was queued
   * - ``ev_unpaired``
     - an entry left the history unpaired, at most one per cycle
   * - ``ev_busy``
     - a record was dropped on a full queue
   * - ``ev_cut_queue``
     - a queued record was dropped because ENABLE was cleared, one per cycle

ENABLE clear and reset
----------------------

When ENABLE is cleared the unit stops at once. A completion in progress is
abandoned and queues nothing, counts nothing and leaves the sequence number
unchanged. The open cluster, the candidates and the history are cleared
without counting. ``rec.valid`` falls, and each queued record is dropped with
one ``ev_cut_queue`` pulse, one record per cycle. Metric results that arrive
while ENABLE is clear are taken and ignored, so the correlator never waits on
a disabled unit.

Reset clears the same state, the queue without pulses, and the sequence
number. ``metric.ready`` is low in reset.

Verification
------------

The bound checker ``enm_fe_sync_chk`` asserts the metric stream rules
(``ready`` low in reset, held data, consecutive counts while enabled), the
queue depth limit, that every pairing gives exactly one of ``ev_sync`` and
``ev_busy``, that the queue depth follows its pushes, pops and cuts, that cuts
happen only while ENABLE is clear and empty the queue, the sequence number
step, that at most one record is pushed for each sample and none with an
:math:`N` of 0, that a push is a BUSY drop exactly when two records wait and
none leaves, that the queue hands out its records in order, that the
calculator answers each start once and within 97, 301 and 165 cycles for the
span, entry and record, that the sequencer is idle again within 594 cycles of
a sample and ``metric.ready`` high within 595, the history count limit and
time order, that every pairing and ageing difference is non-negative, and that
the CORDIC and the divider finish exactly 17 and 61 cycles after their starts.
It also asserts the class rule on the copied table: the span step marks a
class in use exactly when its :math:`D` and :math:`N` are both non-zero
(``a_used_rule``), the ageing span is the largest :math:`D_c + \tau_c` of
those classes (``a_span_rule``), and no class out of use fits in the pairing
scan (``a_fit_used``). The checker ``enm_fe_sync_hist_chk``, bound in the
top-level tests, asserts that the pairing and ageing compares of the history
give the answer of the true, unwrapped time difference.

The testbench ``tb_sync`` drives metric streams and compares every record,
every event pulse and the history count after every sample with the bit-exact
model. ``dv/fe/unit/sync/sync_vectors.py`` builds the streams and runs the
model's sync stage on them. The directed tests cover a single pair, an echo
inside the tolerance, ten arrivals 30 samples apart, a rising metric at the
end of a window, a full history, ageing with a shrinking span, two fitting
entries, a full history whose oldest entry pairs, BUSY drops, ENABLE cleared
with records queued and at six offsets inside a completion that pairs, a
completing sample that opens the next cluster of a stronger echo, a class with
:math:`D` set and :math:`N` at 0 whose spacing the arrivals keep until its
:math:`N` is written, a class of that kind whose :math:`D` would otherwise set
the ageing span, the count wrap, and equal metrics on a plateau, where one
refinement has a denominator :math:`q` that is not positive and one reaches
the clamp of :math:`v`. The plateau test also pairs the corners of the
refinement: a vertex clamped to a quarter sample, :math:`q` below zero off the
centre, a correlation of :math:`2^{17}` shifted right before the
interpolation, equal half-sample magnitudes above the centre, a flat peak (the
arrival and both neighbours equal after the shift, which reads a fraction of
0), and the largest normalizing shift (15). Twelve random tests mix pairs,
lone clusters, register changes, stalls of the resampler, ENABLE clears and
resets in the middle of a completion. The tests are listed in
``dv/fe/unit/sync/sync.list``.
