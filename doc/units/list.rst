List extension
==============

The list extension (``enm_list``) runs one decode at a time. It takes a job
from the soft-buffer manager, has the Viterbi core run the forward pass, and
then traces up to four paths through the core by the serial list Viterbi rule
of the microarchitecture document, section "Serial list Viterbi". Each path is
presented to the CRC check in the feedback unit as 33 words, and the next path
is traced only when the previous one has failed. The unit sends nothing to the
manager. The feedback unit hands the outcome back.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``enm_list``
     - sequencer, node capture, candidate offers
   * - ``enm_list_sort``
     - the three-entry candidate list, insertion and removal
   * - ``enm_list_pathbuf``
     - four-lane path buffer, lane ownership, word presentation

Sequencing
----------

``job.ready`` is high only in the idle state, and a job is taken in the cycle in
which ``job.valid`` and ``job.ready`` are both high. Buffer and mask are held
in registers and drive ``fwd_buf`` and ``fwd_mask`` for the whole decode.
``fwd_start`` and ``trace_start`` are asserted for exactly one cycle, in a cycle
in which ``trace.idle`` is high. They are formed from ``idle`` without a
register, so the core must not derive ``idle`` from them in the same cycle.

.. list-table:: States
   :header-rows: 1

   * - State
     - Action
     - Next state
   * - idle
     - ``job.ready`` high, candidate list cleared when a job is taken
     - forward start on a job
   * - forward start
     - ``fwd_start`` while ``idle`` is high
     - forward wait
   * - forward wait
     - waits for ``fwd_done``
     - trace start
   * - trace start
     - ``trace_start`` with the path's start node while ``idle`` is high
     - trace
   * - trace
     - nodes are captured, written to the path's lane and offered
     - present, after the node of step 0
   * - present
     - 33 word reads are issued, one a cycle
     - verdict, after the read of word 32
   * - verdict
     - waits for ``crc_valid``
     - trace start on a fail with a path left, idle otherwise

Path 1 starts at node (1,053, 0) with cumulative value 0. On a failed
candidate of path :math:`k < 4`, the first list entry is removed in the verdict
cycle, and path :math:`k + 1` starts at the entry's step minus one and its
competitor state, with the entry's cumulative value and the entry's path as
parent. A pass, or the fail of path 4, returns the unit to idle in the next
cycle, where it may take the next job.

Node pipeline
-------------

Every node on ``enm_trace_if`` passes three register stages, so nodes can
arrive in every cycle without a stall.

.. list-table:: Node stages
   :header-rows: 1

   * - Stage
     - Work
   * - capture
     - node step, state, decision, difference and last flag are registered
   * - offer
     - the decoded bit is shifted into the word assembly register, and a
       complete word is written to the path's lane. For a node of step 6 or
       above, the offer is formed with the cumulative value (path value plus
       the node's difference, 8 bits), the resume step :math:`t - 1` and the
       competitor state :math:`((n \ll 1) \bmod 64) \lor (1 - d)`
   * - insert
     - the offer is inserted into the candidate list

Nodes of path 4 are not offered, because no path follows it. A later path
offers every node it traces, also below the step where it meets its parent's
route again. The parent offered those nodes as well, but a path taken from
the later path's offer keeps the later path's competitor branch, so the two
are different paths that start at the same node.

Candidate list
--------------

The list holds three entries in registers. Entry 0 is the head.

.. list-table:: Entry fields
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``cum``
     - 8
     - cumulative value
   * - ``parent``
     - 2
     - lane of the path that offered the node (path number minus one)
   * - ``step``
     - 11
     - start step of the path that takes the entry, :math:`t - 1`
   * - ``state``
     - 6
     - start state of that path, the competitor predecessor :math:`p'`

An insertion compares the offered value with the three entries in parallel.
An entry stays in its slot when it is valid and its value is equal to or less
than the offer. The offer goes to the first slot whose entry does not stay, the
entries behind it move down by one, and the entry in the last slot falls off.
An offer that is not less than a full list's last entry is dropped. Ties
therefore keep the order in which the nodes were offered, as the ordering rule
requires. Removal shifts every entry up by one. Removal and insertion never
fall in the same cycle, because the last insertion of a trace completes two
cycles after the node of step 0, long before the verdict.

Path buffer
-----------

The path buffer has four lanes, one for each path of the decode. Path
:math:`k` writes lane :math:`k - 1`. Each lane is an ``enm_ram_sp`` of
33 words of 32 bits, which the wrapper keeps in flops. A lane holds only the
steps that its path traced itself, steps 0 to the path's start step. Bits are
shifted into a 31-bit assembly register in descending step order, and the word
is written when the node of a step that is a multiple of 32 arrives. Bit
:math:`j` of lane word :math:`i` holds :math:`u_{32i+j}`. Bits of a path's
first word above its start step hold stale data and are never selected.

For every lane the unit keeps the start step of its path (its top owned step)
and its parent lane. Lane 0 is its own parent. When a path starts, its
ancestor chain is formed (the path itself, its parent, the parent's parent and
so on, repeated at lane 0 once lane 0 is reached). Start steps strictly
increase along the chain, because a path starts below the node it branched
from. For each chain position, the word index of the top step and a
thermometer mask of the owned bits within that word are registered.

A lane is written only while its path is traced, and read only while a path is
presented. The two never overlap, so one address bus serves all four lanes.

Presentation
------------

Word :math:`i` is read from every lane in the chain at once. For chain position
:math:`m`, the owned mask is all ones when :math:`i` is below the top word,
the thermometer mask when it equals the top word, and zero above. A bit is
taken from the lane of the first chain position that owns it. This is the
first ancestor that owns the step, and the path's own lane wins wherever it
owns the bit.

.. list-table:: Presentation stages
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - lane read request for word :math:`i`, owned masks per chain position
   * - 1
     - per-lane bit select from the owned masks, bits 24 to 31 cleared for
       word 32
   * - 2
     - lane read data arrives, the word is the OR of each lane's data AND its
       select, registered
   * - 3
     - ``word_valid`` with ``word_data`` and ``word_index``

Words 0 to 32 leave on 33 consecutive cycles, ``word_last`` with word 32.
``rank`` is the lane of the presented path and ``final_cand`` is high for
lane 3. Both hold from the start of the path's trace until the next path
starts. A ``crc_valid`` is accepted from the cycle after the read of word 32
is issued, which is before ``word_last``, so a verdict in any cycle after the
last word is taken.

Cycle counts
------------

.. list-table:: Cycle counts of the unit
   :header-rows: 1

   * - Interval
     - Cycles
   * - ``job.valid`` taken to ``fwd_start`` (core idle)
     - 1
   * - ``fwd_done`` to ``trace_start`` (core idle)
     - 1
   * - node of step 0 on the interface to word 0 on ``cand``
     - 5
   * - word 0 to word 32
     - 32
   * - failing ``crc_valid`` to ``trace_start`` (core idle)
     - 1
   * - passing or fourth failing ``crc_valid`` to ``job.ready``
     - 1

With a core that starts its node stream 7 cycles after ``trace_start`` and
then delivers one node every 4 cycles, word 0 of path 1 follows ``fwd_done`` by
4,225 cycles, and word 0 of a later path starting at step :math:`s` follows the
failing verdict by :math:`4s + 13` cycles.

Hazards
-------

.. list-table::
   :header-rows: 1

   * - Hazard
     - Cover
   * - two offers in consecutive cycles
     - the insertion completes in one cycle on the registered list, so the
       next offer sees the updated list
   * - removal and insertion together
     - removal happens only in the verdict state, after the node pipeline has
       drained, and the bound checker asserts it
   * - lane write during a read
     - writes happen only during a trace and reads only during a presentation
   * - stale bits above a path's start step
     - the owned masks never select them
   * - empty list on a fail
     - cannot occur, because path 1 offers 1,048 nodes and each taken entry
       leaves the entries behind it. The unit would end the job, and the
       bound checker flags the early return to idle

Bound checker
-------------

``enm_list_chk`` is bound into ``enm_list``. It asserts the following:

* ``job.valid`` holds with stable buffer and mask until it is taken, and
  ``job.ready`` is high exactly while no job is in progress.
* ``fwd_start`` and ``trace_start`` come only while ``idle`` is high, one
  forward pass per job and traces only after it, and ``node_last`` comes with
  step 0.
* The list entries are packed towards the head and sorted by value. An
  insertion grows a list that is not full by one, a removal shrinks it by
  one, and removal needs an entry. At most one of clear, insertion and
  removal happens in a cycle.
* ``word_index`` runs 0 to 32 on consecutive cycles, ``word_last`` marks word
  32 only, and ``rank`` holds through a candidate. Ranks of a job count up
  from 0 and ``final_cand`` marks rank 3.
* Every ``crc_valid`` follows a ``word_last`` with no other verdict between
  them, and no candidate starts while a verdict is due.
