Soft-buffer manager
===================

The soft-buffer manager (``enm_sbm``) owns the HARQ process table, the pool of
32 soft buffers, the buffer ages and the link flush. Every change to the table
or the pool is made by one of four operations, which pass through a short
pipeline around the process-table RAM. Combining and the soft-buffer RAM port
are built by ``enm_sbm_combine`` and ``enm_sbm_soft``, which the manager
instantiates.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``enm_sbm``
     - issue, pipeline stages, process table, burst and decode sequencing,
       flush sweep, outputs
   * - ``enm_sbm_rules``
     - the HARQ rules and the decode outcome table, as one decision per
       operation
   * - ``enm_sbm_pool``
     - per-buffer owner, allocation, lock and age, per-link counts, share rule,
       lowest free buffer and timeout candidate
   * - ``enm_sbm_pkg``
     - operation codes and the pool command

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``PoolBufs``
     - 32
     - soft buffers
   * - ``TableLinks``
     - 8
     - links, a power of two
   * - ``TableProcs``
     - 32
     - processes per link, a power of two
   * - ``AgeW``
     - 16
     - age counter width. LIFETIME must stay below :math:`2^{AgeW}`.

Operations and priority
-----------------------

One operation is issued per cycle at most, in this order of priority.

.. list-table::
   :header-rows: 1

   * - Operation
     - Source
     - Issued when
   * - release
     - ``release_in`` while the decode of the burst in flight runs
     - its process is not in the pipeline
   * - burst
     - a descriptor while no burst is in flight
     - the pipeline is empty and the decision event of the previous burst is
       not being sent
   * - timeout
     - the registered timeout candidate
     - no descriptor waits and its process is not in the pipeline
   * - flush step
     - the flush sweep
     - no descriptor waits, no timeout issues, its process is not in the
       pipeline and is not the process of the burst in flight

``desc_ready`` and ``release_in.ready`` are high exactly in the cycle their
operation issues. A waiting descriptor holds back timeouts and flush steps, so
the pipeline drains and the burst issues at most three cycles after it is
presented to an idle manager. A descriptor presented while a burst is in flight
is taken in the cycle after that burst's decision event at the earliest. Ingest
offers a descriptor only after ``admit``, so this case does not arise in the
block.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Action
   * - issue
     - 0
     - read request to the process table (``enm_ram_sp``, 2-cycle read)
   * - s1
     - 1
     - wait
   * - s2
     - 2
     - read data arrives and is registered with the entry's valid bit
   * - s3
     - 3
     - decision by ``enm_sbm_rules``, table write, pool command, event and
       combine start registered
   * - s4
     - 4
     - event, ``bank_free`` or combine start visible. The stage is kept only
       for the same-process stall.

The table RAM has one port, so no operation issues in a cycle in which s3
writes. Four rules keep the pipeline exact:

* Same-process stall. An operation does not issue while an operation of its
  own process is in s1 to s4. Its read therefore follows the previous write to
  that entry, and no bypass is needed.
* Burst drain. A burst issues only into an empty pipeline. The pool summaries it
  uses (owed shares, their sum and the lowest free buffer) are registered one or
  two cycles behind the pool, and the drain makes them current at the burst's
  decision.
* Timeout re-check. The timeout candidate is registered from the pool of the
  previous cycle, so it can name a buffer that was locked or freed in the
  meantime. The s4 stall keeps it from issuing again for the same process, and
  the decision applies a timeout only if the buffer is still allocated to that
  process, unlocked and past its lifetime and the entry is active on it.
  Otherwise the timeout is dropped without a write or an event.
* Lock at the grant. A grant, a restart and a combine into an active buffer set
  the lock in the decision itself, in the same cycle as the table write.

The process table holds 256 entries of ``proc_entry_t``. An entry whose valid
bit (flops, cleared by reset) is low reads as idle without a record.

Pool
----

.. list-table:: Per buffer, in flops
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - owner
     - 8
     - process, link in the upper 3 bits
   * - allocated
     - 1
     -
   * - locked
     - 1
     - set at the grant, cleared by the release
   * - age
     - 16
     - ticks since allocation or restart, saturating
   * - reached
     - 1
     - registered age ≥ LIFETIME, one cycle behind the age

Each link has a count of buffers held, and the pool keeps the number
allocated (``ctrl.pool_used``). Both change at the end of the decision cycle,
so ``ctrl.pool_used`` changes in the cycle of the decision event. A new frame
gets a buffer when a buffer is free and either its link holds fewer than SHARE
buffers or the free buffers exceed the owed shares of the other links. The
lowest free buffer is taken.

The manager reads MAX_TX, SHARE and LIFETIME from ``ctrl`` in every cycle and
keeps no copy per operation. For the rule that a configuration write takes
effect for operations that start after it, an operation starts at its
decision, three cycles after it issues (for a burst, three cycles after the
descriptor handshake). MAX_TX and the comparison of the link's own count with
SHARE use the values of the decision cycle. The owed share of each link is
registered from SHARE of the cycle before the decision, and the sum over all
links from SHARE of two cycles before it. The owed shares of the other links
are that sum less the link's own registered owed share. The held counts do not
change in these cycles, because a burst issues into an empty pipeline.

Ages count ticks at the end of the tick's cycle. The decision that allocates
or restarts a buffer clears its age at the end of the decision cycle, so a tick
in that cycle is not counted. With the decision in cycle :math:`d`, the age in
cycle :math:`c` holds the ticks of cycles :math:`d + 1` to :math:`c - 1`. The
reached flag read in cycle :math:`c` compares the age of cycle :math:`c - 1`
with LIFETIME of cycle :math:`c - 1`, so it counts the ticks of cycles
:math:`d + 1` to :math:`c - 2`. A release decided in cycle :math:`c` reports
the expired flag, and a timeout decided in cycle :math:`c` is applied, exactly
when this flag is set. For example, a release decided three cycles after its
handshake :math:`r` sees a tick of cycle :math:`r + 1` and misses one of cycle
:math:`r + 2`.

A timeout is taken for the lowest buffer that is allocated, unlocked and
reached. It frees the buffer, writes the entry idle without a record and sends
TIMEOUT. A buffer is freed within 256 cycles after it is both reached and
unlocked, which the bound checker asserts.

Burst sequence
--------------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - descriptor handshake to decision
     - 3 (plus up to 3 of drain)
   * - decision to event and ``bank_free`` (not combined)
     - 1
   * - decision to combine start (combined)
     - 1
   * - combine done to ``bank_free`` and ``job.valid``
     - 1
   * - release handshake to decision
     - 3
   * - decision to event
     - 1

``admit`` is high when no burst is in flight, no descriptor waits, no event is
being sent in this cycle and ``event_out.room`` is high. The burst in flight
runs from the descriptor handshake to its decision event. ``job.valid`` is
held until ``job.ready``.

Every descriptor must name an increment from 0 to 4. The combine engine's
length table holds 0 for the numbers 5 to 7, and a combine started with one of
them would walk 2,048 elements and write past the end of its buffer. The
manager does not check the number itself. It relies on ingest, which discards
such a burst as malformed before it offers a descriptor. The bound checker
asserts the rule on every descriptor offered (``a_desc_inc``), and the combine
engine's checker asserts it again at every combine start (``a_start_inc``).

Decision events
---------------

.. list-table:: Header fields set by the manager
   :header-rows: 1

   * - Field
     - Value
   * - type
     - from the HARQ rules or the decode outcome, TIMEOUT for a timeout, 0 for
       a frame abandoned by a flush
   * - link, process
     - the operation's process
   * - seq
     - the burst's sequence number, or the frame's for a release, timeout or
       flush
   * - next_inc
     - NACK and BUSY only
   * - rank
     - ``release_in.rank`` for ACK, zero otherwise
   * - count
     - the count after the burst, zero for DUP, late NACK, BUSY and TIMEOUT
   * - late
     - NACK of a late burst
   * - erased
     - the burst was counted as erased
   * - abandoned
     - the burst abandoned an older frame (carried to the decode's event), or
       a flush abandoned the frame
   * - expired
     - ACK or FAIL of a decode during which the buffer reached its lifetime

Flush
-----

``ctrl.flush_start`` starts a sweep over the 32 processes of ``flush_link``
unless one runs. Each step writes the entry idle without a record. An active
entry's buffer is freed and an event of type 0 with the abandoned flag is
sent, which the feedback unit counts and does not emit. The step of the
process whose burst is in flight waits until that burst's decision, so the
outcome's packet is sent first. ``flush_busy`` is high from the start until the
last step's decision.

Corner cases
------------

The manager resolves the following cases as listed.

.. list-table::
   :header-rows: 1

   * - Case
     - Behaviour
   * - erased flag
     - set only on bursts that are counted as erased, so a late, duplicate or
       busy burst that was erased reports it clear
   * - frame abandoned by a flush
     - event of type 0 with the abandoned flag, no packet
   * - expired flag on ACK
     - set when the buffer reached its lifetime during the decode
   * - NACK after all five increments with none named
     - the last named increment starts at 4, so the first repeat names 0
   * - maximum count
     - compared with ≥ when the outcome is decided, so a frame whose count
       has reached a lowered MAX_TX fails at its next erased burst or failed
       decode, also that of a decode running at the write. The count
       saturates at 15.
   * - FAIL of an erased burst
     - the decision writes the entry idle without a record and frees the
       buffer of an active entry, as for the FAIL of a decode
   * - late burst on a counting process of another frame
     - the process keeps counting
   * - flush request while a flush runs
     - ignored
   * - release while no decode waits
     - ignored, and flagged by the bound checker
   * - descriptor waiting across a decision
     - taken after the decision event of the burst in flight, never in the
       same cycle
   * - increment number above 4 in a descriptor
     - outside the manager's precondition (see the burst sequence). The rules
       still read it as not received, so the read of the received mask stays
       within its five bits, and do not add it to the mask.

Model checking
--------------

Two Murphi models were checked with Rumur before the RTL was written. Both
run in under 20 s on 8 threads.

.. list-table::
   :header-rows: 1

   * - Model
     - Covers
     - Result
   * - ``enm_harq_messages.m``
     - one node, one hub process, both HARQ tables with the counting state,
       a lossy answer channel that reorders, a lossy burst channel, node
       retransmission on its own timer, duplicates, busy refusal, erasures,
       hub timeouts, FAIL at the maximum count
     - no error, 1,284,674 states, about 3 s
   * - ``enm_sbm_pipeline.m``
     - the manager pipeline cycle by cycle: table read at issue and decision
       three cycles later, the four operations, the priority, the
       same-process stall, the burst drain, the registered timeout candidate
       and owed shares, the re-check, the lock at the grant, the flush sweep
     - no error, 402,188 states, about 16 s

The message model checks that no frame is delivered twice, that a delivered
frame is the one the node last sent with that sequence number, that every
resolved burst is answered exactly once, that an answer reaching the node
belongs to its current frame, that a burst the process state does not expect
is an error, and deadlock. Its sizes are 4 frames, 2 sequence numbers, 3
increments, a maximum count of 3 and 2 messages in flight each way. It leaves
out the pool (a grant is refused at random), the soft values (a buffer is the
set of frames combined into it, and the CRC passes only a buffer of one frame)
and the notice queue, whose loss is part of the channel's.

The pipeline model checks that no buffer is held by two processes, that the
table and the pool agree, that only the buffer of the burst in flight is
locked, that a locked buffer is never freed or granted, that the decision
never reads a stale entry, that the registered owed shares are current at a
burst's decision, and, as liveness, that the burst in flight is answered, a
flush ends and a buffer past its lifetime is freed. Its sizes are 2 links of 2
processes, 2 buffers and a share of 1. It leaves out sequence numbers, counts
and masks (the rule that applies is drawn at the decision), ticks (a buffer
reaches its lifetime at random), the combine and the decode (one step each),
the event stream and the soft-buffer RAM.

Counterexamples
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Found
     - Cause
     - Decision
   * - frame delivered twice
     - a retransmission of a delivered frame arrives after the first burst of
       the next frame, which clears the delivery record even when it is
       refused as busy
     - the hub relies on the bursts of one process arriving in the order sent,
       which one acoustic path gives. The burst channel of the model keeps
       order. The interface specification should state this.
   * - answer of an older frame taken for the current one
     - a node reused a sequence number while a burst or answer of the older
       frame was still in flight
     - the node reuses a sequence number only after the older frame can no
       longer be in flight or held by the hub. The model's node waits for this.
   * - deadlock, then a count carried over
     - the counting state has no buffer and no lifetime. A node that gives up
       a frame in counting leaves its count, and a later frame with the same
       sequence number continues it.
     - kept as a residual case next to the duplicate case of the interface
       specification. The node may give up such a frame.
   * - stale table entry at the decision
     - pipeline without the same-process stall
     - same-process stall over s1 to s4
   * - stale owed total at a burst's decision
     - burst issued behind other operations
     - burst drain
   * - locked buffer freed
     - without the s4 stall and the re-check, a timeout candidate registered
       before a burst locked the buffer issued after the burst's decision
     - either defence alone passes. Both are built.

Test cases for the top-level plan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - record cleared by a refused burst
     - deliver seq 3 on a process, exhaust the link's pool, send inc 0 of seq
       4 (BUSY), then inc 0 of seq 3 again with the pool free
     - the last burst is a new frame, decoded, and ACKed with payload
   * - seq reused while active
     - a process active with seq 2 from one frame takes inc 0 of a new frame
       with seq 2
     - the burst is combined into the same buffer, count incremented, decision
       after decode
   * - count carried in counting
     - two erased inc 0 bursts of seq 5 (counting, count 2), then inc 0 of seq
       5 not erased
     - buffer allocated, the decision's count is 3
   * - release and timeout on one process
     - make a buffer reach its lifetime within three cycles of the release
       handshake of a failing decode
     - either FAIL with expired, or NACK followed by TIMEOUT. TIMEOUT never
       comes before the decision, and POOL returns to 0.
   * - free just before a grant
     - a link at its share, and a timeout on another link decided one to three
       cycles before a burst of the first link
     - the burst is granted or refused by the share rule applied after the
       free
   * - burst meets its own timeout
     - present a burst of a process in the cycle of the tick that makes its
       buffer reach the lifetime
     - no TIMEOUT while the decode runs, and the decision has the expired flag
   * - flush of a locked process
     - start a flush of a link while one of its processes is decoding
     - the decode's decision comes first, then the flush frees the buffer and
       ``flush_busy`` falls
