Correlator
==========

The correlator (``enm_fe_corr``) holds the replica, measures its energy when
detection is enabled, and then correlates the newest :math:`R` ring samples
with the replica for every sample written while detection is active. Each
processed sample gives one result on ``enm_fe_metric_if``: the rounded
correlation :math:`C^I, C^Q`, the metric :math:`M`, the window energy
:math:`E_w` and the threshold flag, computed as defined in the front end
arithmetic, section "Correlation (corr)". It contains the replica RAM, a
complex multiply-accumulate pipeline (``enm_fe_corr_mac``) and a serial metric
and threshold unit (``enm_fe_corr_metric``).

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``stat``
     - ``enm_fe_ring_stat_if.corr``
     - write pulse, newest count and fill in, ``corr_ready`` out
   * - ``ring_rd``
     - ``enm_fe_ring_rd_if.reader``
     - word reads in the correlator slots
   * - ``metric``
     - ``enm_fe_metric_if.source``
     - one result per processed sample, to the sync unit
   * - ``ctrl``
     - ``enm_fe_ctrl_if.corr``
     - ENABLE, THRESHOLD, REPLICA_LEN, replica load port, ``active`` out

Replica RAM
-----------

The replica is an ``enm_ram_sp`` of 1,024 x 16 bits (one macro), entry
:math:`k` holding :math:`r^I_k` in bits 7:0 and :math:`r^Q_k` in bits 15:8.
A load from ``rep_we``, ``rep_addr`` and ``rep_data`` is written only while
ENABLE is clear, and the correlator reads the RAM only while ENABLE is set, so
the two never meet on the port. The control unit refuses replica writes while
ENABLE is set, and a write that reaches the correlator while ENABLE is set is
ignored and flagged by the bound checker.

Detection sequence
------------------

.. list-table:: States
   :header-rows: 1

   * - State
     - Work
     - Left when
   * - idle
     - REPLICA_LEN is copied to :math:`R`
     - ENABLE is seen set
   * - measure
     - entries 0 to :math:`R - 1` are read, one a cycle, into the energy
       path of the pipeline
     - the last entry is accumulated, :math:`E_r` is kept, ``active`` rises
   * - wait
     - THRESHOLD is copied
     - a sample is pending
   * - start, load
     - the first sample :math:`n - R + 1`, its word and the word count of
       the window are formed
     - after one cycle each
   * - run
     - the window words are read and accumulated
     - the last sample is accumulated
   * - metric
     - rounding, metric, threshold test
     - the result enters the output register

Clearing ENABLE returns the correlator to idle in the next cycle from any
state. The window in work, the pending sample and a result not yet taken by
the sync unit are dropped, ``metric.valid`` and ``active`` fall in the cycle
ENABLE is seen clear, and nothing more is emitted. Detection starts
:math:`R + 8` cycles after ENABLE is first seen set. :math:`R` stays fixed
until ENABLE is cleared, and THRESHOLD is read once per processed sample, in
the cycle the sample is taken from the pending register.

Flow control
------------

A sample is processed when its write pulse is seen while ``active`` is high
and the fill, which then includes the sample, is at least :math:`R`. Its
count goes into a one-entry pending register, and the correlator takes it
from there when the previous sample is finished. ``corr_ready`` is low in the
cycle of such a write pulse and while the pending register is full, so the
ring accepts the next sample only once the correlator has started on the
pending one. It is high while detection is off. At most three samples are in
the correlator at once: one pending, one in work and one in the output
register.

Window reads
------------

The window of sample :math:`n` is :math:`t_0 = n - R + 1` to :math:`n`. It
spans :math:`W = \lfloor n/2 \rfloor - \lfloor t_0/2 \rfloor + 1` words
(modulo 4,096), so :math:`W = (R + 1)/2` for odd :math:`R` and :math:`R/2` or
:math:`R/2 + 1` for even :math:`R`, depending on whether :math:`t_0` is odd.
The words are requested in order from word :math:`\lfloor t_0/2 \rfloor`, and
each grant in a correlator slot gives a word every second cycle. Every word
returns as two sample slots on consecutive cycles, even half first. A replica
index runs with the slots, starting at :math:`-1` when :math:`t_0` is odd and
at 0 otherwise, so the unused even half of the first word and the unused odd
half of the last word carry an index outside :math:`0 \ldots R - 1` and are
not accumulated. The replica entry of each slot is read two cycles ahead, so
it arrives with the ring data.

Multiply-accumulate pipeline
----------------------------

Every multiplier of the pipeline is 8 x 8 bits. A sample value is split into
a signed high byte and an unsigned low byte, so each of the four products
:math:`r x` takes two parts and each square takes three, because
:math:`x_h^2 \cdot 2^{16}` and :math:`x_l^2` do not overlap and can be
placed side by side.

.. list-table:: Pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - operands
     - :math:`x^I, x^Q` (16 bits) and :math:`r^I, r^Q` (8 bits) registered
   * - parts
     - :math:`r x_h` and :math:`r x_l` for the four products, :math:`x_h^2`,
       :math:`x_h x_l` and :math:`x_l^2` for the two squares, 14 parts
       registered
   * - products
     - :math:`r x = r x_h \cdot 2^8 + r x_l` (24 bits) and
       :math:`x^2 = \{x_h^2, x_l^2\} + x_h x_l \cdot 2^9` (32 bits)
   * - terms
     - :math:`r^I x^I + r^Q x^Q`, :math:`r^I x^Q - r^Q x^I` (25 bits), and
       :math:`(x^I)^2 + (x^Q)^2` as two 17-bit sums of the low and the high
       16 bits, all zero in a cycle without a sample
   * - accumulate
     - :math:`c^I, c^Q` (35 bits) as an 18-bit low and a 17-bit high part,
       :math:`E_w` (42 bits) as a 16-bit low and a 26-bit high part

Each accumulator registers the carry out of its low part, and the high part
adds it in the next cycle together with the next term. The sums have settled
one cycle after the last term, and ``done`` rises in the cycle after that,
six cycles after the last sample enters the pipeline. The accumulators are cleared before
each window. During the energy measurement the replica entry is fed in as
the sample and the replica inputs are zero, so the energy accumulator gives
:math:`E_r`.

Metric and threshold
--------------------

The metric unit runs a fixed schedule of 24 steps with one 18 x 18 unsigned
multiplier and three accumulators. The multiplier forms four 9 x 9 quarters,
registered, then in the next stage places the outer two side by side and adds
the inner two, and in the stage after that shifts both by 18 bits times the
digit position and hands them to the accumulator of the product's target,
zero to the others. A product issued in step :math:`s` is accumulated at the
end of step :math:`s + 4`.

The accumulators (``enm_fe_corr_acc``) are built of 18-bit segments. Each
segment adds its slices of the two inputs and the 2-bit carry that the
segment below registered in the previous cycle, so an accumulator of
:math:`n` segments has settled :math:`n - 1` cycles after its last product:
:math:`M` (36 bits) after one cycle, the 52-bit sum after two and the
68-bit sum after three.

.. list-table:: Schedule
   :header-rows: 1

   * - Step
     - Work
   * - 0
     - :math:`c + 2^{15}` for I and Q, :math:`E_w` captured
   * - 1
     - shift by 16 and saturation to 18 bits, giving :math:`C^I, C^Q`
   * - 1 to 6
     - the six partial products of :math:`E_r` (two 18-bit digits) and
       :math:`E_w` (three 18-bit digits) into a 68-bit sum
   * - 2
     - magnitudes :math:`|C^I|, |C^Q|`
   * - 7, 8
     - :math:`|C^I|^2` and :math:`|C^Q|^2` into :math:`M`
   * - 14, 15
     - THRESHOLD times the two digits of
       :math:`\lfloor E_r E_w / 2^{32} \rfloor` into a 52-bit sum
   * - 22
     - :math:`M \cdot 2^{16}` compared with that sum, giving the flag
   * - 23
     - ``done``

The scale products are issued first, because the threshold products read
their sum. That sum and :math:`M` have settled at the start of step 14, and
the 52-bit sum at the start of step 22. The other steps issue nothing.

Timing
------

The figures below follow from the pipeline and the schedule. Counted from the
cycle a pending sample is taken, the result enters the output register after
:math:`2W + 37` or :math:`2W + 38` cycles (the extra cycle aligns the first
request with a correlator slot), which is :math:`R + 37` to :math:`R + 40`
cycles. A new sample can be taken in the next cycle, so back-to-back samples
are processed every :math:`R + 38` to :math:`R + 41` cycles, 1,065 at most
for :math:`R = 1024` against the 3,840 cycles of the input rate. With the
correlator idle, a sample's result is valid :math:`R + 39` to :math:`R + 42`
cycles after its write pulse, and the sync unit's ready can only add to this.

While a sample waits in the pending register, ``corr_ready`` stays low and the
ring holds the next sample back. The pending sample waits for the sample in
work, at most :math:`R + 41` cycles, and for the output register, which the
sync unit empties within one cluster completion (595 cycles at most), so the
ring's wait is bounded by :math:`R + 636` cycles (interface specification,
section "Converter stream"). The checker ``enm_fe_wait_chk``, bound to the
top, asserts that bound on every wait in every top-level test and prints the
longest wait. The test ``corr_wait`` drives it with :math:`R = 1{,}024` and
runs of beats 40 cycles apart, which place a third sample behind a pending
one. The longest wait was 934 cycles over 6 waits (``make test-fe``), against
a bound of 1,660. In the other 57 top-level tests the ring never held a sample
back. With that replica the wait is
set by the correlator's own time, and no test measures a wait behind a cluster
completion with a short replica.

Reset
-----

Reset returns the correlator to idle with nothing pending and no result
valid. Neither the replica RAM nor the data registers are cleared, and
:math:`E_r` is measured again each time ENABLE is set.

Assertions
----------

The bound checker ``enm_fe_corr_chk`` checks the following:

* No replica write arrives while ENABLE is set.
* ``active`` is high only with ENABLE set, and ``corr_ready`` is high while
  ``active`` is low.
* A sample is processed only on a write pulse while active, and holds
  ``corr_ready`` low in that cycle.
* ``metric.valid`` is high only with ENABLE set, and while it waits for ready
  it stays high with stable fields, unless ENABLE is cleared.
* Every ring read lies inside the window of the sample in work.
* Results come one per processed sample, in order of the samples, with at
  most three samples outstanding.
