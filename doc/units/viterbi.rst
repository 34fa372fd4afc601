Viterbi core
============

The Viterbi core (``enm_vit_core``) runs the forward pass of a decode over one
locked soft buffer and then traces paths through the trellis for the list
extension. It reads the soft buffer through ``enm_soft_rd_if`` and talks to the
list extension through ``enm_trace_if``. Every rule that decides a decision
bit, a metric difference or a path metric is given in the microarchitecture
document, section "Decoder arithmetic", and the core follows it bit for bit.

The core has 16 ACS units and takes four cycles for a trellis step. The forward
pass stores the 64 path metrics before every 32nd step in a checkpoint RAM.
Decisions and metric differences are kept for two windows of 32 steps only,
in two traceback banks. A trace walks one window at one step a cycle while the
ACS array recomputes the window below it from its checkpoint into the other
bank, so a trace runs at about four cycles a step.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``enm_vit_core``
     - session control, bank tags, choice of the first window to recompute
   * - ``enm_vit_fetch``
     - soft-buffer requests, word FIFO, LLR unpacking and masking, branch
       metrics
   * - ``enm_vit_acs``
     - step sequencing, path metrics, 16 ACS units, checkpoint RAM, saturation
       of the differences
   * - ``enm_vit_acs_unit``
     - one add-compare-select
   * - ``enm_vit_trace``
     - decision flops, difference RAMs, state recursion, node output pipeline

Sessions
--------

The core is in one of three states: idle, forward pass or trace. ``idle`` is
high only in the idle state, and ``fwd_start`` and ``trace_start`` are taken
only while it is high. A start that arrives while the core is busy is ignored,
and the bound checker flags it. When both starts arrive together the forward
pass is taken.

``fwd_start`` latches ``fwd_buf`` and ``fwd_mask`` for the whole decode. The
traces of the decode read the same buffer with the same mask, so the list
extension must not start another forward pass until the decode is finished.
``fwd_done`` is a one-cycle pulse in the first cycle in which ``idle`` is high
again. A trace ends with the node that carries ``node_last``, and ``idle``
rises in the following cycle.

Reset clears the session state, the FIFOs and both bank tags. The RAMs and the
decision flops are not reset, because the tags guard every read of them. A
trace must start at a step from 0 to 1,053. The core does not check that a
forward pass has run since reset. A trace without one returns nodes computed
from undefined checkpoints.

LLR fetch and branch metrics
----------------------------

The buffer base is 320 times the buffer number, formed from two shifts and an
add when the forward pass starts. The requester reads words in ascending
order, at most one a cycle, and keeps at most four words requested or stored.
``req_valid`` stays high with a stable address until the request is taken.
Responses fill a four-word FIFO.

The unpacker takes one LLR a cycle from the head word. A pattern counter runs
from 0 to 23 alongside the position, and an LLR is replaced by zero when its
increment ``PunctInc[q]`` is not in the mask. Every third LLR completes a step,
and the eight branch metrics of the step (one for each code word
:math:`c_2 c_1 c_0`) go into a two-entry metric FIFO. The unpacker needs three
cycles for a step against the four of the ACS array, so it runs ahead once the
first words have arrived.

The forward pass is one segment of 1,054 steps that starts at word 0. A
recomputation is one segment per window, from window :math:`k` down to window
0. A window starts at position :math:`96k`, which is always the start of a
puncturing period, so the pattern counter restarts at zero. The first word and
the LLR offset within it come from constant tables indexed by the window. At
the end of a segment the rest of the current word is dropped and the next
segment's first word is read, even when it is the same word.

.. list-table:: Segment words
   :header-rows: 1

   * - Segment
     - First word
     - Words
   * - forward pass
     - 0
     - 317
   * - window :math:`k`, full
     - :math:`\lfloor 96k / 10 \rfloor`
     - 10 or 11, from a table
   * - first window of a trace, steps 0 to :math:`r`
     - :math:`\lfloor 96k / 10 \rfloor`
     - one more than the number of word boundaries crossed

ACS array
---------

A step is executed in four groups. Group :math:`g` handles the butterflies
:math:`j = 8g` to :math:`8g + 7`, which read the metrics of states
:math:`2j` and :math:`2j + 1` and produce states :math:`j` and :math:`j + 32`.
ACS unit :math:`l` of group :math:`g` computes state
:math:`8g + (l \bmod 8) + 32 \lfloor l / 8 \rfloor`. The code word of each
branch is a constant of the group and the unit, so a unit selects its two
branch metrics with an 8-to-1 multiplexer.

.. list-table:: ACS pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - group cycle
     - read two old metrics, add the branch metrics, subtract, select; groups 0
       to 2 store their new metrics in a 48-entry holding register, group 3
       writes all 64 metrics back
   * - write cycle
     - saturate the 16 differences to 63, write 16 decision bits and one
       difference word into the traceback bank of the window

The old metrics of group :math:`g` are states :math:`16g` to :math:`16g + 15`.
They are still needed by later groups of the same step, so no new metric is
written back before the last group. The next step starts in the cycle after
the last group, and the array stalls between steps only when the metric FIFO is
empty or a window cannot start yet.

Checkpoints
-----------

The checkpoint RAM has 132 words of 16 metrics (192 bits), word
:math:`4w + g` holding states :math:`16g` to :math:`16g + 15` before step
:math:`32w`. It is built from three 256 x 64 macros. The forward pass writes
word :math:`g` of a checkpoint in group cycle :math:`g` of the first step of the
window, while the array reads the same 16 metrics.

A recomputation loads a checkpoint straight into the metric registers. The four
words are requested in the group cycles of the last step of the previous window
and land two cycles later, each after its own group has read the old metrics.
The last step of a recomputed window does not write its new metrics back,
because nothing uses them. Word 0 lands before group 0 of the next step, so the
next window follows with no gap. The first window of a trace loads its
checkpoint the same way right after the start, while its first words are
fetched.

Traceback banks
---------------

Window :math:`w` (steps :math:`32w` to :math:`32w + 31`) is always held in
bank :math:`w \bmod 2`. The forward pass writes every window into its bank and
so leaves window 32 in bank 0 and window 31 in bank 1. Each bank has a tag with
a valid bit, the window number and the highest row written. The tag is cleared
when the first step of a window starts and set when the last difference word is
written. A forward pass clears both tags first.

.. list-table:: Traceback memory, per bank
   :header-rows: 1

   * - Array
     - Shape
     - Built from
   * - decisions
     - 32 rows of 64 bits, row = step mod 32
     - flops
   * - differences
     - 128 words of 16 x 6 bits, word = 4 (step mod 32) + :math:`n_4 n_3`
     - two 256 x 64 macros

Difference lane :math:`8 n_5 + (n \bmod 8)` of a word holds state :math:`n`.
The difference RAM is written by the ACS array and read by the trace, always
in different banks. The wrapper of a 128-word RAM still takes the eight-bit
address of a 256-word macro, so the address is padded with a zero.

Trace
-----

A trace starts at node :math:`(s, n)`. The state recursion keeps the step, the
state and the 64 decision bits of the step in registers. Each cycle it emits
the node, forms :math:`n_{t-1} = ((n_t \ll 1) \bmod 64) \lor d_t(n_t)` and
loads the decision word of step :math:`t - 1`. The word is loaded only when
the bank tag shows that step, and the recursion waits otherwise. The emitted
node requests its difference word, and the node leaves the core three cycles
after it was emitted, with all outputs registered.

When a trace starts in window :math:`W`, the core picks the first window to
recompute from the bank tags.

.. list-table:: First window to recompute
   :header-rows: 1

   * - Banks hold
     - Recomputed windows
   * - neither :math:`W` up to step :math:`s` nor more
     - :math:`W` (steps up to :math:`s` only), then :math:`W - 1` to 0
   * - :math:`W`, not :math:`W - 1`
     - :math:`W - 1` to 0
   * - :math:`W` and :math:`W - 1`
     - :math:`W - 2` to 0

Recomputation then runs down to window 0 without gaps. Window :math:`k` may
start once the trace has left window :math:`k + 2`, which held the same bank.
A window recomputed from its checkpoint gets the same branch metrics and
starting metrics as in the forward pass, so its decisions and differences are
those of the forward pass.

Cycle counts
------------

The counts below are from ``fwd_start`` or ``trace_start`` to ``fwd_done`` or
to the node with ``node_last``, with a soft-buffer port that is always ready and
answers two cycles after a request. A busy soft-buffer port adds its stall
cycles.

.. list-table:: Cycle counts
   :header-rows: 1

   * - Operation
     - Cycles
   * - forward pass
     - 4,225
   * - trace of path 1 from (1,053, 0)
     - 4,037
   * - trace from step 1,052 with neither bank useful
     - 4,257
   * - trace from step 1,053 with neither bank useful
     - 4,261
   * - trace from step :math:`s` in a window held together with the window
       below it, :math:`s < 64`
     - :math:`s + 5`

Hazards
-------

.. list-table::
   :header-rows: 1

   * - Hazard
     - Cover
   * - metric read after write-back within a step
     - new metrics held until the last group
   * - checkpoint word landing on metrics still to be read
     - word :math:`g` lands two cycles after group :math:`g` of the last step
       has read them
   * - recomputation overwriting a bank the trace still reads
     - window :math:`k` waits until the trace has left window :math:`k + 2`
   * - trace reading a window that is not complete
     - bank tag set with the last write, checked for every decision word
   * - word FIFO overflow
     - at most four words requested or stored
   * - path-metric wrap
     - spread bound of the microarchitecture document, asserted every step

Assertions
----------

The bound checker ``enm_vit_core_chk`` is bound into ``enm_vit_core``. It
checks that starts arrive only while idle and never together, that a trace
starts below step 1,054, that ``fwd_done`` comes only in a forward pass, that
node steps count down by one from the start step with ``node_last`` exactly at
step 0, and that nodes appear only during a trace. On the soft-buffer port it
checks that a waiting request holds its address, that every response has a
request, that the word FIFO has room for each response and that nothing is in
flight while idle. After every metric write-back it checks the path-metric
spread against the bound of the microarchitecture document, and it checks that
no difference bank is written and read in the same cycle.
