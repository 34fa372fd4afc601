Code design
===========

The puncturing table and the interleaver constants are chosen by
``scripts/code_design.py``. It writes the code package
(``rtl/pkg/enm_code_pkg.sv``), the C header of the reference model
(``dv/model/enm_code_tables.h``), the code tables of the interface
specification and the tables of this section. The search is deterministic and
takes about 15 seconds on eight cores. Its inner loops are in
``scripts/code_search.c``, which the script compiles with ``-O2`` into the
build folder.

.. code-block:: sh

   python3 scripts/code_design.py            # search and rewrite the outputs
   python3 scripts/code_design.py --check    # exit 1 unless the outputs match

Puncturing search
-----------------

Every cumulative code is a time-varying code of period 8 on the 64-state
trellis of the mother code. The script evaluates it on the period-expanded
graph of 512 nodes (state and step modulo 8):

* It is catastrophic when the graph has a cycle of zero output weight other
  than the zero-input loop at state 0. Such a cycle is found by removing,
  until none is left, every node without a zero-weight successor.
* Its free distance is the least output weight of a path that leaves state 0
  with input one and first returns to state 0, over all 8 starting phases.
* Its weight spectrum A(w) counts those error events of weight w, summed over
  the 8 starting phases, and B(w) is their total input weight. A(w) divided by
  8 is the usual per-phase figure.

Increment 0 is chosen first, from every set of 10 of the 24 pattern
positions. A rotation by whole steps only moves the starting phase, so one
mask of each rotation class is tried. Each later increment is then chosen from
the positions still free, given the earlier increments. Among the
non-catastrophic choices the script keeps those of the highest free distance
d and ranks them by A(d), A(d + 1) and A(d + 2) in turn, then by B(d) to
B(d + 2), then by the smallest position mask (bit q set for pattern position
q). At rate 4/5, 8,435 rotation classes reach the highest free distance of 4,
and the spectrum decides among them. At rate 2/3 a single choice reaches 6.

The increments are disjoint and nested, so a lower rate only adds output
weight to every path. Free distance therefore cannot fall as the rate drops and
no lower rate can be catastrophic. The script still checks both at every rate
and fails when either is violated.

.. begin distance table (written by scripts/code_design.py)

.. list-table:: Free distance and weight spectrum per cumulative rate
   :header-rows: 1

   * - Rate
     - Increments
     - Free distance
     - A(d)
     - A(d + 1)
     - A(d + 2)
     - B(d)
     - B(d + 1)
     - B(d + 2)
   * - 4/5
     - 0
     - 4
     - 2
     - 59
     - 372
     - 7
     - 398
     - 3677
   * - 2/3
     - 0 to 1
     - 6
     - 39
     - 0
     - 464
     - 168
     - 0
     - 3418
   * - 1/2
     - 0 to 2
     - 9
     - 10
     - 46
     - 77
     - 30
     - 144
     - 334
   * - 2/5
     - 0 to 3
     - 11
     - 2
     - 19
     - 48
     - 6
     - 52
     - 179
   * - 1/3
     - 0 to 4
     - 15
     - 24
     - 24
     - 48
     - 56
     - 64
     - 176

.. list-table:: Interleaver spread and collisions
   :header-rows: 1

   * - Increment
     - Spread over 16
     - Collisions
   * - 0
     - 77
     - 0
   * - 1
     - 15
     - 0
   * - 2
     - 30
     - 2
   * - 3
     - 30
     - 2
   * - 4
     - 31
     - 0

.. end distance table

Interleaver choice
------------------

Increment :math:`k` is interleaved by
:math:`\pi_k(i) = (b_k + a_k i) \bmod N_k`, which needs only a counter, an
adder and a compare per element. Impulse bursts erase consecutive transmitted
elements, so the step :math:`a_k` is chosen for burst spreading. The primary
criterion is the spread, the least :math:`|\pi_k(i) - \pi_k(i')|` over
:math:`0 < |i - i'| \le 16`, which is largest. Ties are broken by the same
spread of the inverse permutation, then by the spread over
:math:`|i - i'| \le 32`, then by the smallest step.

The offset does not change the spread. It is used to keep bursts that hit the
same transmitted index in two transmissions apart on the trellis. Offset
:math:`b_0` is zero, and each later :math:`b_k` minimizes the collisions, the
number of indices :math:`i` at which element :math:`i` of increment :math:`k`
and element :math:`i` of an earlier increment lie within 6 trellis steps of
each other. Ties take the smallest offset. The erasure target of the error-rate
measurement is the final judge of both constants.

Error-rate measurement
----------------------

The error rates are measured by ``scripts/ber.py`` (``make ber``) on two
decoders that see the same channel samples. The floating-point decoder is the
NumPy model of ``scripts/float_model.py``, a CRC-aided serial list Viterbi
decoder with L = 4 on the unquantized LLR :math:`2y/\sigma^2`. The fixed-point
decoder is the bit-exact reference model of the decoder arithmetic, called
through its C library. Every frame carries a random payload and is sent with
BPSK over AWGN.

The fixed-point path models the demodulator and the block as follows:

* The demodulator sends :math:`x = \min(127, \max(-128, \mathrm{round}(32 y)))`
  for a received sample :math:`y` of unit signal amplitude.
* The burst header carries the noise scale
  :math:`s = \min(255, \mathrm{round}(64 / \sigma^2))`, so the 6-bit LLR
  after scaling is about four times :math:`2y/\sigma^2`.
* Scaling, erasure and saturating combining follow the interface
  specification.

Eb/N0 is referred to the 1,024 payload bits. For a cumulative rate it counts
every transmitted bit of increments 0 to :math:`k`. In the HARQ runs every
transmission sees the same noise power, and Eb/N0 is stated at the rate of
increment 0 (1,024 payload bits in 1,318 transmitted bits).

.. list-table:: Measurements
   :header-rows: 1

   * - Measurement
     - Channel
     - Figure
     - Target
   * - gap at 1% FER, per cumulative rate
     - AWGN, increments 0 to :math:`k` received once
     - fixed-point minus floating-point Eb/N0 at 1% FER
     - at most 0.25 dB
   * - erasure target
     - AWGN, 10% of every transmission erased in bursts of 16 LLRs at random
       places, increments sent in order until the CRC passes
     - fraction of frames whose fixed-point decode passes within five
       transmissions, at the required Eb/N0
     - at least 99%

The Eb/N0 at 1% FER is interpolated linearly in log FER between the two grid
points around it. A point without an error counts as half a frame in error.
The required Eb/N0 of the erasure target is the floating-point model's 99%
point, interpolated in the same way on the fraction of frames not decoded,
plus the 0.25 dB that the fixed-point decoder is allowed. Every decoded
payload is compared with the one sent, and a wrong payload with a passing CRC
fails the run. The full run uses 10,000 frames a point, and ``--quick`` uses
300 frames a point on every second grid point as a smoke test.

Results
~~~~~~~

``make ber`` (10,000 frames a point, seed 1) gave the figures below. Every
target was met, and no wrong payload was delivered.

.. list-table:: Eb/N0 at 1% FER over AWGN
   :header-rows: 1

   * - Rate
     - Floating point (dB)
     - Fixed point (dB)
     - Gap (dB)
     - Target (dB)
   * - 4/5
     - 4.09
     - 4.15
     - 0.06
     - at most 0.25
   * - 2/3
     - 3.64
     - 3.67
     - 0.03
     - at most 0.25
   * - 1/2
     - 3.03
     - 3.04
     - 0.02
     - at most 0.25
   * - 2/5
     - 2.92
     - 2.92
     - 0.00
     - at most 0.25
   * - 1/3
     - 2.78
     - 2.78
     - -0.01
     - at most 0.25

.. list-table:: Erasure target
   :header-rows: 1

   * - Figure
     - Value
   * - floating-point 99% point
     - -0.43 dB
   * - required Eb/N0 (plus the 0.25 dB allowance)
     - -0.18 dB
   * - frames decoded within five transmissions, fixed point
     - 99.63% (target at least 99%)
   * - frames decoded within five transmissions, floating point
     - 99.65%
