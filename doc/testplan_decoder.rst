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
       percentage of cycles. Data is random while ``rsp_valid`` is low.
   * - job driver
     - Writes the frame's buffer, waits 0 to ``GAP`` cycles after the last
       verdict, holds ``valid`` with the buffer and mask until ``ready`` and
       then drives random values on the unused fields.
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
       buffer.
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
counts at the end.

The budget is exact only in tests without refused reads. With ``req_ready``
dropping, the core keeps requests waiting ahead of need, so subtracting the
waiting cycles gives a lower bound of the unstalled time. Every noisy rate
therefore runs once with ``STALL=0``.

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
   * - ``dec_noisy_verdict``
     - rate 2/5 with verdicts up to 61 cycles late and no gap between jobs
     - 40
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
   * - ``EBN0``
     - 400
     - Eb/N0 in hundredths of a dB
   * - ``STALL``
     - 10
     - percentage of cycles that start a run of ``req_ready`` low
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

Limits
------

The testbench leaves these cases out:

* The job driver never offers a job while a decode runs, as the manager never
  does, so the list's handling of an early job is not exercised.
* Each increment is received once, so combined values of repeated increments
  appear only through the saturated frames.
* The decode time is bounded only from below when reads are refused, as
  described above.
* Verilator starts every register at zero unless the testbench is built with
  ``--x-initial unique`` and run with ``+verilator+rand+reset+2``. The flow's
  simulation command always starts from a random register state drawn from
  the seed.

Results
-------

Both simulators ran the whole list, and all 21 tests passed. In each run the
RTL matched the model on every one of about 1,770 completed decodes (about 500
failing and 400 passing at ranks 2 to 4) in candidate words, traces, outcomes
and ranks, and five to seven more decodes were cut by a reset. No decode
exceeded the budget. The longest decode without refused reads took 21,183
cycles, for the all-zero frame with four full-length traces. About 80 traces of
paths 2 to 4 started on the first step of a window, 90 on the last step, 50 in
window 0 and 120 in the top 32 steps. A further 4,000 noisy frames at eight
other seeds and settings matched in Verilator. With random initial registers,
Verilator also passed ``dec_reset`` and 30 frames of ``dec_noisy_r12`` on
three seeds. Run one test at a time, the list takes about 2 minutes in the
simulator and 1.5 minutes in Verilator, after a Verilator build of about 1.5
minutes.
