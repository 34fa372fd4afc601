Decoder testbench
=================

The Viterbi core (``enm_vit_core``) and the list extension (``enm_list``) are
tested together in ``tb_decoder``, connected by their own trace interface. The
testbench stands in for the soft-buffer manager on the job and soft-buffer read
ports and for the feedback unit's CRC check on the candidate port. Every
expected value comes from the bit-exact decoder model, called through DPI-C for
each frame, or from the testbench's own forward pass, which follows the decoder
arithmetic of the microarchitecture document and gives the decision bit and
metric difference of every node. The testbench itself encodes, adds noise and
writes the soft buffer, all from the interface specification.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Part
     - Behaviour
   * - soft-buffer memory
     - 32 buffers of 320 words in the layout of the microarchitecture
       document. A request is taken when ``req_valid`` and ``req_ready`` are
       both high, and its data returns two cycles later, in order.
       ``req_ready`` drops in runs of 1 to 8 cycles, started in a given
       percentage of cycles. In the first-read mode it instead refuses the
       first read of every forward pass and trace for 1 to ``FIRST_STALL``
       cycles. Data is random while ``rsp_valid`` is low.
   * - job driver
     - Writes the frame's buffer, waits 0 to ``GAP`` cycles after the last
       verdict, holds ``valid`` with the buffer and mask until ``ready`` and
       then drives random values on the unused fields. In ``dec_overlap`` it
       writes the next frame into another buffer and raises ``valid`` while
       the previous decode runs.
   * - CRC check
     - CRC-24 of the interface specification over words 0 to 32 of each
       candidate. The verdict is a one-cycle ``crc_valid`` pulse 1 to
       ``VERDICT_DELAY`` + 1 cycles after word 32. ``crc_pass`` is random
       outside the pulse.
   * - monitor
     - Follows the job, trace, node and candidate streams and compares them
       with the model's candidates of the same frame.
   * - case reader
     - Reads saved frames from ``dv/tests/cases``.

A frame is written into a random buffer. LLRs of increments outside the job's
mask are filled with the saturated LLRs of another random frame, the four
spare bits of every word and the LLR slots past position 3,161 are random, and
the three unused words of the buffer are random, so the decoder must honour the
mask and the word layout to match the model. The rest of the memory starts
random.

Checks
------

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - candidate words
     - Every candidate's 33 words equal the model's candidate of the same rank.
   * - outcome
     - Pass or fail and the passing rank equal the model's. No candidate
       follows a pass, and no more than four are presented.
   * - distinct candidates
     - No candidate of a decode has the 33 words of an earlier candidate of
       the same decode.
   * - presentation
     - ``word_index`` counts 0 to 32, ``word_last`` is high on word 32 only,
       ``rank`` carries the list rank minus one and ``final_cand`` is high on
       every word of the fourth candidate only.
   * - traces
     - Path 1 starts at node (1053, 0). Path k + 1 starts at the step below
       the model's divergence step, and only after the verdict that path k
       failed. A trace starts only after ``fwd_done`` and while ``idle`` is
       high, and never during another trace.
   * - node stream
     - Steps fall by one from the start step to 0 and ``node_last`` marks
       step 0 only. Each state is the predecessor named by the previous
       node's decision bit and equals the state of the model's path at that
       step. Each decision bit and metric difference equals that of the
       testbench's own forward pass.
   * - forward pass
     - One start per job, on the job's buffer and mask, and one
       ``fwd_done``.
   * - soft-buffer reads
     - Only during a decode and only within words 0 to 316 of the job's
       buffer. ``fwd_buf`` and ``fwd_mask`` keep the job's values from
       ``fwd_start`` to the final verdict.
   * - job handshake
     - ``ready`` is low from the cycle a job is taken to its final verdict.
       A job offered during a decode is taken in the cycle after the final
       verdict, and the driver's offer holds until it is taken.
   * - decode budget
     - Every step of the decode within its figure in the budget table below,
       plus the cycles in which the testbench refused a read during the step.
       The whole decode within the sum of its steps.
   * - decode time
     - From the cycle the job is taken to the final verdict, less the cycles
       in which a request waited for ``req_ready``, at most 27,000 cycles.
       This leaves the ingest and combine share of the interface
       specification's 30,000-cycle decision bound.
   * - reset
     - After a reset in mid-decode, no request, node, word or start appears
       for 200 cycles and ``ready`` is high by then. The next frame decodes
       correctly.
   * - unknown values
     - Handshakes and strobes are never unknown out of reset, nor is the data
       they qualify.
   * - progress
     - A job without its final verdict 60,000 cycles after it is offered stops
       the test.

Each test also counts the traces of paths 2 to 4 that start on the first or
last step of a window, in window 0 and in the top 32 steps, and prints the
counts at the end. It counts as well the later candidates of the model whose
divergence node, a step and the state of the path at that step, equals that
of an earlier candidate of the same decode. Such a pair arises when a path
meets its parent's route again and offers the nodes below, which the parent
offered too. The two candidates differ above the node, so they are different
paths and the distinctness check holds them like any other pair.

Decode budget
-------------

The figures are the cycle counts of the Viterbi core and list extension
sections, which the microarchitecture's cycle budget adds up, with a
soft-buffer port that is always ready and answers two cycles after a request.
A refused read is a cycle of the decode in which ``req_valid`` is high and
``req_ready`` is low. The testbench counts these cycles for each step, and the
step may take its figure plus that count. The allowed time of a decode is the
sum of the figures of the steps it ran, the testbench's own verdict delays and
its refused reads, so a decoder that loses cycles when reads are refused fails
the check.

.. list-table::
   :header-rows: 1

   * - Step
     - From, to
     - Cycles
   * - job to forward pass
     - job taken, ``fwd_start``
     - 1
   * - forward pass
     - ``fwd_start``, ``fwd_done``
     - 4,225
   * - first trace start
     - ``fwd_done``, ``trace_start``
     - 1
   * - trace of path 1
     - ``trace_start``, ``node_last``
     - 4,037
   * - trace of a later path from step :math:`s \ge 64`
     - ``trace_start``, ``node_last``
     - :math:`4s + 49`
   * - trace of a later path from step :math:`s < 64`
     - ``trace_start``, ``node_last``
     - :math:`s + 5`
   * - last node to word 0
     - ``node_last``, word 0
     - 5
   * - candidate words
     - word 0, word 32
     - 32
   * - verdict
     - word 32, ``crc_valid``
     - the testbench's delay
   * - next trace start
     - failing ``crc_valid``, ``trace_start``
     - 1

The Viterbi core section gives 4,257 cycles for a trace from step 1,052 and
4,261 from step 1,053 when neither traceback bank is useful, and recomputation
runs down to window 0 at four cycles a step. A later trace from step
:math:`s` is therefore allowed :math:`4{,}257 - 4 (1{,}052 - s)` cycles. Every
later trace follows a full trace, which leaves windows 1 and 0 in the banks,
so a trace from below step 64 takes the section's :math:`s + 5` cycles. For a
rate-4/5 frame whose four candidates fail, the figures add up to at most
21,186 cycles and the verdict delays.

Refused reads that the core's word FIFO absorbs cost no time but still extend
the allowance, so runs with random refusals leave several hundred cycles of
slack in each decode. The first read of a forward pass or trace finds nothing
else in flight, and every refused cycle of it delays the step. The first-read
runs therefore hold the decoder to within a cycle of its figures, and every
noisy rate also runs once with ``STALL=0``.

Tests
-----

The list is ``dv/tests/decoder.list``. Each test ends with ``TEST PASSED`` or
with ``TEST FAILED`` and an error.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Frames
   * - ``dec_clean``
     - noise-free LLRs of random magnitude at each cumulative mask, 00001 to
       11111. Every frame must pass at rank 1 with the sent payload.
     - 20
   * - ``dec_noisy_r45`` to ``dec_noisy_r13``
     - BPSK over AWGN at one cumulative mask, at 3.25, 2.75, 2.0, 2.0 and
       1.75 dB Eb/N0 for rates 4/5 to 1/3, where a quarter to a third of the
       frames fail and a third of the passes are at ranks 2 to 4. Two seeds
       per rate, one of them without refused reads.
     - 300 per rate
   * - ``dec_noisy_mixed``
     - random masks with increment 0 set, 2.25 dB
     - 60
   * - ``dec_noisy_stall``
     - rate 1/2 with a run of refused reads starting in 60% of the cycles
     - 40
   * - ``dec_noisy_first``
     - rate 2/3 at 2.75 dB and random masks at 2.25 dB, the first read of
       every forward pass and trace refused for up to 8 or 20 cycles, and no
       other refusals
     - 80
   * - ``dec_noisy_verdict``
     - rate 2/5 with verdicts up to 61 cycles late and no gap between jobs
     - 40
   * - ``dec_combined_r45``, ``dec_combined_r13``
     - two to three (rate 4/5, -0.25 dB) or two to four (rate 1/3, -2.0 dB)
       noisy copies of every received increment, combined as described
       below. The rate-4/5 run has no refused reads.
     - 60, 40
   * - ``dec_combined_mixed``
     - random masks with increment 0 set, one to three copies of each
       received increment, -1.0 dB
     - 60
   * - ``dec_overlap``
     - noisy frames at random masks and 2.0 dB, each next job offered during
       the running decode. The offer is raised in the cycle after the take,
       at a random cycle of the forward pass, at a random cycle of the
       traces, after a random candidate's last word, or together with the
       final verdict. One seed without refused reads, one with verdicts in
       the cycle after the last word.
     - 80
   * - ``dec_shared_node``
     - rate 2/3 at 2.25 dB, where about one decode in seven presents a
       candidate on an earlier candidate's divergence node. The test finds
       these candidates from the presented words and the trace starts, counts
       them and those that pass, and fails with fewer than four.
     - 80
   * - ``dec_saved``
     - the saved cases at ranks 2, 3 and 4 and all-fail, and three cases in
       which a wrong tie rule of the candidate list changes the result
       (equal values inserted ahead of earlier ones, and a value equal to the
       third entry of a full list replacing it)
     - 7
   * - ``dec_zero``
     - all LLRs zero at each cumulative mask. Every frame must fail.
     - 5
   * - ``dec_erased``
     - mask 00001 with increment 0 all zero and the other increments holding
       a strong frame. Every frame must fail.
     - 4
   * - ``dec_wrong_sign``
     - saturated, noise-free or 5 dB frames with one to three bursts of 2 to
       16 positions at 31 against the sent bits
     - 30
   * - ``dec_edges``
     - saturated frames with a stretch of 1 to 24 steps of zero or
       unit LLRs at the start, at the end or inside, so that candidates
       fall on the lowest offered steps and in the top window
     - 40
   * - ``dec_latency``
     - the all-zero frame, in which every candidate value ties so that all
       four paths trace from the top of the trellis, and random LLRs at each
       mask. All must fail within the budget.
     - 11
   * - ``dec_reset``
     - noisy frames at random masks and 1.75 dB, every second one cut by a
       reset within its first 15,000 cycles
     - 16

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``TEST``
     -
     - test name. Names starting with ``dec_noisy`` select the noisy test.
   * - ``FRAMES``
     - per test
     - frames per mask or in all
   * - ``MASK``
     - 1
     - received mask of the noisy test
   * - ``MIXED``
     - 0
     - 1 draws a random mask per frame
   * - ``COPIES``
     - 3
     - largest number of copies of an increment in the combined test, up
       to 4
   * - ``EBN0``
     - 400
     - Eb/N0 in hundredths of a dB
   * - ``STALL``
     - 10
     - percentage of cycles that start a run of ``req_ready`` low
   * - ``FIRST_STALL``
     - 0
     - largest refusal of the first read of a forward pass or trace in
       cycles. 0 turns the first-read mode off.
   * - ``VERDICT_DELAY``
     - 4
     - largest extra verdict delay in cycles
   * - ``GAP``
     - 20
     - largest gap before a job in cycles
   * - ``CASES``
     -
     - folder of the saved cases, searched upward from the run folder when
       not given

Channel model
-------------

Each code bit is sent as +1 or -1 with Gaussian noise of variance
:math:`1 / (2 R \, E_b/N_0)`, where :math:`R` is 1,024 over the number of
received positions. The received value times 32, rounded and clipped to 127,
is the 8-bit demodulator LLR, and the scaling of the interface specification
with a scale of 64 gives the 6-bit LLR. The received mask is applied by the
decoder, and every increment appears once.

The combined tests send each received increment one to ``COPIES`` times with
fresh noise at the given Eb/N0 and a scale drawn from 48 to 80 for each copy.
At least the lowest received increment is repeated. The soft buffer then holds
what the manager leaves by the combining rule of the interface specification.
The first copy is written, and every repeat is added with saturation to
:math:`\pm 31` by the model's combining function. A test fails when fewer than
a quarter of the repeated positions end unsaturated.

Running
-------

The test runner takes the list, the file list and the top:

.. code-block:: sh

   python3 scripts/run_tests.py --list dv/tests/decoder.list \
       --filelist dv/unit/decoder/tb_decoder.f --top tb_decoder \
       --sim-cmd "$SIM_CMD" --extra "$(ls $PWD/dv/model/*.c)"

``SIM_CMD`` is the simulation command of the flow (see ``tools/``). Verilator
builds the same testbench once and runs every line of the list as plusargs:

.. code-block:: sh

   verilator --binary --timing --assert --top-module tb_decoder \
       -F dv/unit/decoder/tb_decoder.f dv/model/*.c -o tb_decoder
   obj_dir/tb_decoder +verilator+seed+1 +TEST=dec_noisy_r12 +MASK=7 +EBN0=200 +FRAMES=150

The file list also takes the bound checkers of both units, so their assertions
run in every test.

Model against an exhaustive search
----------------------------------

The list rule of both models is checked by ``make test-models`` against an
independent search in the test itself. For a short terminated frame of 12 to
22 steps, the search encodes every input sequence with six zero tail bits,
takes its path metric with the branch metric of the decoder arithmetic over
the received mask, and sorts the paths. The four paths that the bit-exact
model (``enm_list_paths``, the decoder's list without the CRC) and the
floating-point model (``list_paths``) trace for the frame must be different
terminated paths with the four least metrics, in order, and each path's
cumulative value must equal its metric less that of path 1. The check needs
the four least metrics within 63 of the least, because larger metric
differences are clipped, and a frame that breaks this fails the test.

.. list-table::
   :header-rows: 1

   * - Frames
     - Stimulus
     - Count
   * - noisy
     - random inputs, LLRs of magnitude 1 to 3 plus uniform integer noise,
       every cumulative mask, 12 to 20 steps
     - 240
   * - two events
     - a random frame at magnitude 20 with two single-input error events
       weakened to magnitude 1, the lower one costing one more than the
       upper. The four best paths are the sent one, each event alone and
       both events, and the last starts on the node of the third.
     - 12

A second test decodes 120 noisy full-length frames at rates 4/5, 2/3 and 1/2
with the bit-exact model and requires four different paths with cumulative
values in ascending order, and at least one candidate on an earlier
candidate's node.

Limits
------

The testbench leaves these cases out or bounds them loosely:

* The manager offers a job only after the outcome of the previous one, so the
  early offers of ``dec_overlap`` test the list extension's own rule that
  ``ready`` is high only while it is idle, not a case that the block can
  produce.
* The combined LLRs are formed by the testbench with the model's combining
  function. The manager's combine path is tested by its own testbench and at
  the top level, not here.
* In runs with random refusals the budget leaves the slack described above.
  A decoder that loses fewer cycles to refused reads than its word FIFO
  absorbs passes those runs and is caught only by the first-read runs.
* The exhaustive search covers frames of at most 22 steps. At full length
  the list rule rests on the RTL against the model, the distinctness check
  and the full-length model test, not on a search for the four best paths.
* Verilator starts every register at zero unless the testbench is built with
  ``--x-initial unique`` and run with ``+verilator+rand+reset+2``. The flow's
  simulation command always starts from a random register state drawn from
  the seed.

Results
-------

The simulator ran the whole list of 29 tests (``make test-decoder``), and all
passed. The RTL matched the model on every one of 2,168 completed decodes (703
failing and 439 passing at ranks 2 to 4) in candidate words, traces, outcomes
and ranks, and seven more decodes were cut by a reset. No step exceeded its
budget. In every run without refused reads the forward pass took 4,225 cycles
and the trace of path 1 4,037, and the least slack of a decode was 0 cycles.
The first-read runs left 1 cycle, and the runs with random refusals 631 to
4,675 cycles. The longest decode without refused reads took 21,190 cycles, for
the all-zero frame with four full-length traces. About 105 traces of paths 2
to 4 started on the first step of a window, 135 on the last step, 50 in
window 0 and 130 in the top 32 steps.

The combined tests put 301,760 positions of repeated increments into the
decoder, 228,738 of them unsaturated. In ``dec_overlap``, 72 of 80 jobs were
offered during the previous decode and waited for it, and each was taken in
the cycle after its final verdict. Verilator passed both ``dec_noisy_first``
seeds, the three combined tests, both ``dec_overlap`` seeds and six of the
older tests (``dec_clean``, ``dec_saved``, ``dec_latency``, ``dec_reset``,
``dec_noisy_verdict`` and ``dec_noisy_stall``). The rest of the list was not
rerun in Verilator.

In the noisy runs (``dec_noisy_*``), 105 of 2,106 later candidates (5.0%)
started at an earlier candidate's divergence node. They fell in 105 of the 881
decodes that traced a second path, never more than one in a decode. Over the
whole list 142 later candidates did so, and no candidate repeated an earlier
one of its decode. In ``dec_shared_node``, 11 of 173 later candidates started
on an earlier candidate's node and none of them passed. Verilator passed
``dec_shared_node`` with 8 such candidates, one of which passed at rank 4, as
well as ``dec_saved`` and the first ``dec_noisy_r45`` run.

``make test-models`` passed its 40 tests, with both models equal to the
exhaustive search on all 252 short frames. Copies of both models that offer
only the nodes above the step where a later path meets its parent's route
failed the search on the first two-event frame (a fourth path of metric 54
where the fourth best has 31), and the bit-exact copy found no candidate on an
earlier candidate's node in the full-length test.

Each new check was seen to fail on a copy of the testbench. A soft-buffer port
that answers one cycle later failed the first run without refused reads at
its first forward pass. A port that stays closed for two uncounted cycles
after the first read's refusal failed both first-read runs, while a port that
does so for three cycles after every random refusal passed the runs with
random refusals, as the limits above describe. A job port that lets the
decoder see a job one cycle late, and one that shows ``ready`` during a
decode, both failed ``dec_overlap``. A soft buffer that clips LLRs to 23 failed
every combined test. On a copy of the design whose candidate list keeps its
first entry when a path takes it, the distinctness check reported repeated
candidates in a run of 20 rate-4/5 frames at 2.75 dB.

Earlier, both simulators ran the list of 21 tests, and 4,000 noisy frames at
eight other seeds and settings matched in Verilator. With random initial
registers, Verilator also passed ``dec_reset`` and 30 frames of
``dec_noisy_r12`` on three seeds. On a loaded machine with three jobs, the
list of 28 tests took 2.6 minutes in the simulator, about 8 minutes of
simulation in all, of which the seven new tests take 1.5 minutes. With two
jobs the list of 29 tests now takes 163 seconds of simulation in all, 8 of
them for ``dec_shared_node``.
