Enamel-HARQ microarchitecture
=============================

The block is built from seven units under ``enm_harq_top``. Units talk through
SystemVerilog interfaces with modports, and the top level has flat ports only.
Every unit runs on the one clock and resets synchronously. This document gives
the units, the interfaces between them, the RAMs, the cycle budget and every
rule that decides a decoder result bit for bit. The port-level behaviour is in
the interface specification.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - ingest
     - ``enm_ingest``
     - parses burst headers, applies erasure flags, scales LLRs, checks the
       length, writes a staging bank and serves it de-interleaved
   * - soft-buffer manager
     - ``enm_sbm``
     - process table, pool, ages and timeouts, flushes, combining into the soft
       buffers, decode jobs and outcomes
   * - Viterbi core
     - ``enm_vit_core``
     - LLR fetch, branch metrics, 16 ACS units, checkpoints, windowed traceback
       memory and trace
   * - list extension
     - ``enm_list``
     - decode sequencing, serial list Viterbi with L = 4, path buffer,
       candidate presentation
   * - feedback and output
     - ``enm_feedback``
     - CRC check, outcome hand-back, decision packets, payload, notice queue,
       per-link counters
   * - transmit
     - ``enm_transmit``
     - payload slots, CRC, encoder, puncturing, interleaving, ``m_mod``
       packets
   * - control
     - ``enm_control``
     - APB4 registers, timebase, global counters, interrupt

Each unit has a document of its own with its pipeline, RAM use and cycle
counts: Ingest unit, Combine engine and soft-buffer port, Soft-buffer manager,
Viterbi core, List extension, Feedback and output unit, Transmit unit and
Control unit.

.. code-block:: text

                  burst_if             job_if             trace_if
   s_llr -> ingest ------> manager ------------> list <-----------> core
                             ^  |                 |                  |
                  release_if |  | event_if        | cand_if          | soft_rd_if
                             |  v                 v                  |
                           feedback <-------------+        manager <-+
                              |
                              +--> m_pay
   s_pay -> transmit --> m_mod                control: APB4, ctrl_if, irq

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - Interface
     - From, to
     - Contents
   * - ``enm_axis_if``
     - top, units
     - AXI4-Stream with ``tuser``
   * - ``enm_burst_if``
     - ingest, manager
     - burst descriptor (valid, ready), staging read port, bank free, admit
   * - ``enm_soft_rd_if``
     - core, manager
     - soft-buffer word reads, in order, one response per request
   * - ``enm_job_if``
     - manager, list
     - decode job (buffer, received mask)
   * - ``enm_trace_if``
     - list, core
     - forward pass start and done, trace start, node stream
   * - ``enm_cand_if``
     - list, feedback
     - candidate words in step order, CRC verdict
   * - ``enm_release_if``
     - feedback, manager
     - decode outcome (pass, rank)
   * - ``enm_event_if``
     - manager, feedback
     - decision and notice headers, output room
   * - ``enm_ctrl_if``
     - control, all
     - configuration, tick, pool status, flush, error pulses, causes, counter
       read

Receive sequence
~~~~~~~~~~~~~~~~

Ingest writes a burst into a staging bank while it arrives. It accepts the last
beat only while ``admit`` is high, and then offers the descriptor. The manager
takes one descriptor at a time and resolves it against the process table. When
the burst is not combined, the manager frees the bank at once and sends the
decision event. When it is combined, the manager reads the bank in increment
order through the staging read port, writes the soft buffer, frees the bank and
offers a decode job. The list extension runs the forward pass and traces
through the core, presents candidates to the feedback unit, and the feedback
unit returns the outcome through ``enm_release_if``. The manager applies the
outcome to the table and the pool and sends the decision event, after which the
feedback unit emits the packet. ``admit`` is low from the descriptor's
acceptance until that event and while the output lacks room.

Staging read port
~~~~~~~~~~~~~~~~~

Element :math:`j` of the increment in mother order is at ``rd_index`` :math:`j`
of the bank. Data returns ``RamRdLatency`` cycles after ``rd_en``. The manager
may read every cycle.

Node stream
~~~~~~~~~~~

A trace started at step :math:`s` and state :math:`n` emits one node a cycle or
slower, steps :math:`s, s - 1, \ldots, 0`, with no backpressure. Each node gives
its step :math:`t`, its state :math:`n_t` (the state after input :math:`u_t`),
the survivor decision bit :math:`d_t(n_t)` and the metric difference
:math:`\Delta_t(n_t)`. The decoded bit is bit 5 of the state. The node of step
0 carries ``node_last``.

Cycle budget
~~~~~~~~~~~~

The decision for a burst follows its last accepted beat by one combine and one
decode. The figures below are the worst cases of each step, measured in the
unit testbenches, for a rate-4/5 burst whose four candidates all fail.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - ingest pipeline to the descriptor
     - 6
   * - manager resolution and grant
     - 5
   * - combine of 1,318 LLRs
     - 1,324
   * - forward pass, 1,054 steps
     - 4,225
   * - trace of path 1
     - 4,037
   * - traces of paths 2 to 4, each at most (from step :math:`s`, :math:`4s + 49` for
       :math:`s \ge 64` and :math:`s + 5` below)
     - 4,261
   * - four CRC presentations of 33 words with verdicts
     - 164
   * - decision to the start of the packet
     - 10
   * - total
     - about 22,550

The limit of the interface specification is 30,000 cycles. The top-level
latency test measures the whole path from the last beat to the decision
packet.

Handshake rules
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Interface
     - Rule
   * - ``enm_burst_if``
     - ``bank_free`` comes at least one cycle after the descriptor's handshake
       and frees the bank of the burst in flight. ``admit`` is low from the
       descriptor's handshake until its decision event has been sent, while a
       descriptor waits, and in the cycle an event is sent.
   * - ``enm_trace_if``
     - A start counts only in a cycle where ``idle`` is high, and a forward
       pass wins over a trace in the same cycle. The buffer and mask are taken
       at ``fwd_start`` and serve every trace of the decode. ``fwd_done`` is a
       one-cycle pulse in the first cycle ``idle`` is high again, and ``idle``
       rises the cycle after ``node_last``.
   * - ``enm_cand_if``
     - ``rank`` carries the list rank minus one, as in the decision header.
       ``final_cand`` is high on every word of the fourth candidate. The
       verdict has no delay limit, and nothing is presented between word 32
       and its verdict.
   * - ``enm_job_if``
     - A job is over at its final verdict (a pass or the fourth failure). The
       manager offers the next job only after the outcome of the previous one.
   * - ``enm_event_if``
     - An event of type 0 only updates counters (a frame abandoned by a
       flush) and sends no packet. ``room`` is registered, so it reflects
       events up to the previous cycle.

Code tables
-----------

The puncturing table and the interleaver constants are produced by the code
design script (``scripts/code_design.py``), which searches the table, checks
every cumulative rate for catastrophic behaviour and free distance, and writes
``rtl/pkg/enm_code_pkg.sv`` and the table of the interface specification. Both
outputs are committed with the script.

Decoder arithmetic
------------------

This section fixes every rule that decides a decoder result. The reference
model follows it bit for bit.

States and trellis
~~~~~~~~~~~~~~~~~~

The state after input :math:`u_t` is the 6-bit value
:math:`n = (u_t, u_{t-1}, \ldots, u_{t-5})` with :math:`u_t` in bit 5. Its two
predecessors are :math:`p_b = ((n \ll 1) \bmod 64) \lor b` for
:math:`b \in \{0, 1\}`, and :math:`b` is :math:`u_{t-6}`. The branch from
:math:`p_b` to :math:`n` outputs the three code bits of the encoder with input
:math:`u_t = n_5` and register :math:`p_b`.

LLR fetch
~~~~~~~~~

The decoder reads the three combined LLRs :math:`L_0, L_1, L_2` of step
:math:`t` from mother positions :math:`3t` to :math:`3t + 2`. An LLR whose
increment is not in the job's received mask is taken as zero.

Branch metric
~~~~~~~~~~~~~

For code bits :math:`c_0, c_1, c_2` the branch metric is

.. math::

   \mathrm{bm} = \sum_{j=0}^{2} [c_j \ne h_j] \, |L_j|, \qquad h_j = [L_j < 0]

It lies in 0 to 93 (7 bits). It differs from the correlation metric by a
constant per step and a factor of two, so it makes the same decisions.

Path metrics
~~~~~~~~~~~~

Path metrics are 12-bit and wrap modulo 4096. Before step 0, state 0 has metric
0 and every other state 1024. For state :math:`n` at step :math:`t`,
:math:`m_b = \mathrm{PM}(p_b) + \mathrm{bm}(p_b \to n)` modulo 4096. The
difference :math:`D = m_1 - m_0` is read as a 12-bit two's-complement number.
The decision is :math:`d = 1` when :math:`D < 0` and :math:`d = 0` otherwise, so
a tie takes the even predecessor. The new metric is :math:`m_d`, and the node's
metric difference is :math:`\Delta = \min(63, |D|)`.

After six steps every survivor starts in state 0, because any path from state 0
has a metric of at most :math:`6 \times 93 = 558 < 1024`. From then on the
spread of the 64 metrics is at most 558, and during the first six steps at most
:math:`1024 + 558 = 1582`. Candidate metrics differ by at most
:math:`1582 + 93 = 1675 < 2048`, so the modulo comparison is exact. The bound
checker asserts the spread at every step (at most 1582 before step 6 and at most
558 after).

Windows and checkpoints
~~~~~~~~~~~~~~~~~~~~~~~

Window :math:`w` holds steps :math:`32w` to :math:`32w + 31` (window 32 holds
steps 1,024 to 1,053). Checkpoint :math:`w` holds the 64 metrics before step
:math:`32w`. The forward pass writes checkpoints 0 to 32 and leaves window 32 in
a traceback bank. A window recomputed from its checkpoint has exactly the
decisions and differences of the forward pass.

Serial list Viterbi
~~~~~~~~~~~~~~~~~~~

Path 1 is traced from state 0 after step 1,053, that is from node
(1053, 0). Its candidates are its nodes of steps 6 and above, with cumulative
value :math:`\Delta_t(n_t)`.

A candidate is a node :math:`(t, n)` of a path :math:`j` together with a
cumulative value. Taking it gives a new path that takes the competitor branch
into :math:`n`, from :math:`p' = p \oplus 1` where :math:`p` is the survivor
predecessor. The new path owns steps 0 to :math:`t - 1`, which are traced from
node :math:`(t - 1, p')` down to step 0. Steps :math:`t` and above come from
path :math:`j`, and through it from the first ancestor that owns them. Every
node the new path traces on its own steps is a candidate, with the cumulative
value of the candidate taken plus the node's :math:`\Delta`. The competitor
branch changes :math:`u_{t-6}`, so nodes of steps 0 to 5, whose competitors
start from a state other than 0, are never offered.

The new path usually meets the route of path :math:`j` again below :math:`t`
and follows it from there. Its nodes below that step were offered by path
:math:`j` as well, and they are offered again with the new path's larger
cumulative value. A path taken from such an offer keeps the competitor branch
into :math:`(t, n)`, so it differs from the path taken from the same node of
path :math:`j`, and two paths of a decode can start at the same node. The
cumulative value of a path is the sum of the :math:`\Delta` at its competitor
branches, which equals its metric less that of path 1 while no
:math:`\Delta` on it is clipped at 63. When the four least metrics of
terminated paths lie within 63 of the least, the four paths are therefore
those four, in order of metric, with equal metrics in either order. Offering
only the nodes above the meeting step would lose the paths that carry
competitor branches on both sides of it.

The candidate list holds at most three entries, ordered by cumulative value and,
among equal values, by the order in which they were offered. Nodes are offered
in the order traced, which is descending step within a path. An offered
candidate is inserted after every entry of equal or smaller value, and the list
then keeps its first three. A candidate equal to the third entry of a full list
is therefore not kept. Path :math:`k + 1` takes the first entry, which is
removed. Cumulative values are 8-bit and never exceed :math:`3 \times 63`.

Candidates are presented in rank order. Path 1 is traced and presented first.
Path :math:`k + 1` is traced only when path :math:`k` failed its CRC. After the
fourth failure the decode fails.

Candidate words
~~~~~~~~~~~~~~~

A candidate is presented as 33 words. Word :math:`i` carries :math:`u_{32i+j}`
in bit :math:`j`. Word 32 carries the CRC bits :math:`u_{1024} \ldots u_{1047}`
in bits 0 to 23 and zero above. Words 0 to 31 are the payload.

RAMs
----

Every RAM sits behind ``enm_ram_sp``, which keeps arrays of 4,096 bits or less
in flops and builds larger ones from the kit's single-port SRAM macros of 256,
512 or 1,024 words. Macro outputs are registered before any row multiplexer, so
read data arrives two cycles after the request for every RAM.

.. list-table::
   :header-rows: 1

   * - RAM
     - Owner
     - Words x bits
     - Built from
   * - soft buffers
     - manager
     - 10,240 x 64
     - 10 macros of 1,024 x 64
   * - process table
     - manager
     - 256 x entry
     - 1 macro of 256 x 32
   * - staging, per bank
     - ingest
     - 2,048 x 6
     - 2 macros of 1,024 x 8
   * - checkpoints
     - core
     - 33 x 4 words of 16 metrics
     - 256 x 64 macros
   * - window decisions, per bank
     - core
     - 32 x 64
     - flops
   * - window differences, per bank
     - core
     - 32 x 4 words of 16 differences
     - 256 x 64 macros
   * - path buffer, per lane
     - list
     - 33 x 32
     - flops
   * - payload slots
     - transmit
     - 1,024 x 32
     - 1 macro of 1,024 x 32
   * - interleave, per bank
     - transmit
     - 2,048 x 1
     - flops

The macros are no deeper than 1,024 words because a 2,048-word macro leaves
only about 1.2 ns of the period after its slow-corner clock-to-output. At the
slow corner the 1,024-word macros used here have a clock-to-output of 7.12 to
7.34 ns and the 256-word macros 5.19 to 5.22 ns, which leaves at least 2.69 ns
of slack at the wrapper's output register (``make synth``).

Soft-buffer words hold 10 LLRs, LLR :math:`i` in bits :math:`6i + 5` to
:math:`6i`, for mother positions :math:`10w` to :math:`10w + 9` of word
:math:`w`. Buffer :math:`b` starts at word :math:`320b` and uses 317 words.
