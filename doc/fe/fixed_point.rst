Doppler front end arithmetic
============================

This section defines every computed value of the front end in integers, so
that the bit-exact model and the RTL agree on every output beat. Shifts of
signed values are arithmetic (``>>>`` rounds toward minus infinity). ``sat(v,
W)`` clamps ``v`` to the range of a W-bit two's complement number. Products
and sums are exact unless a rounding or truncation is written. Times are
sample counts modulo :math:`2^{32}`, positions are counts with 16 fraction
bits modulo :math:`2^{48}`, and phases are fractions of a turn in units of
:math:`2^{-32}`, modulo :math:`2^{32}`. The constant tables (filter, Farrow
coefficients, CORDIC angles, half-sample interpolator and fraction correction)
come from the design script and are part of this specification.

CORDIC
------

One CORDIC is used in three places. It takes a vector :math:`(x, y)` of W-bit
signed values, an angle :math:`z` of 32 bits, and runs 16 iterations on
(W + 2)-bit signed registers. The angle table is
:math:`A_i = \mathrm{round}(\arctan(2^{-i}) \cdot 2^{32} / 2\pi)` for
:math:`i = 0 \ldots 15`.

Rotation mode. If bits 31:30 of :math:`z` are 01 or 10, the vector is first
negated and :math:`2^{31}` is subtracted from :math:`z`. Then for each
:math:`i`, with :math:`z` read as signed:

* :math:`z \geq 0`: :math:`x' = x - (y \ggg i)`, :math:`y' = y + (x \ggg i)`,
  :math:`z' = z - A_i`
* :math:`z < 0`: :math:`x' = x + (y \ggg i)`, :math:`y' = y - (x \ggg i)`,
  :math:`z' = z + A_i`

Vectoring mode (magnitude). If :math:`x < 0`, the vector is first negated.
Then for each :math:`i`:

* :math:`y < 0`: :math:`x' = x - (y \ggg i)`, :math:`y' = y + (x \ggg i)`
* :math:`y \geq 0`: :math:`x' = x + (y \ggg i)`, :math:`y' = y - (x \ggg i)`

The magnitude is the final :math:`x`. Both modes leave the gain
:math:`G \approx 1.6468` in the result, which the users below absorb. The
serial CORDIC finishes exactly 17 cycles after its start.

Serial divider
--------------

Every division is an unsigned restoring division of a numerator of at most 60
bits by a divisor of at most 32 bits, giving :math:`\lfloor n / d \rfloor`. It
finishes exactly 61 cycles after its start. A zero divisor gives all ones, and
no use below can produce one.

Down-conversion (ddc)
---------------------

Input sample :math:`m` (counted from reset) is :math:`x_m`, 16 bits. The NCO
phase is :math:`\phi_0 = 0` and :math:`\phi_{m+1} = \phi_m + \mathrm{CARRIER}`,
with CARRIER read at sample :math:`m`. The mixer rotates
:math:`(4 x_m, 0)` (W = 18) by :math:`-\phi_m` (the 32-bit two's complement
negation) and rounds both outputs to
:math:`u = (v + 4) \ggg 3`, which fits 16 bits.

The low-pass filter has 48 taps :math:`h_0 \ldots h_{47}`, 16-bit signed, with
a DC gain of :math:`2^{16}`. Its delay line starts at zero after reset. Every
fourth input sample (:math:`m = 3, 7, 11, \ldots`) produces a baseband sample

.. math::

   s = \mathrm{sat}\Bigl(\bigl(\textstyle\sum_{k=0}^{47} h_k u_{m-k} + 2^{14}\bigr) \ggg 15,\ 16\Bigr)

for I and Q alike, with :math:`u_j = 0` for :math:`j < 0`. An input sample
dropped by the FIFO is not an input sample in this numbering.

Correlation (corr)
------------------

The replica has :math:`R` entries :math:`r_k = (r^I_k, r^Q_k)`, 8 bits each,
entry 0 first in time. For the baseband sample with count :math:`n` and the
window :math:`x_k = s_{n-R+1+k}`:

.. math::

   c^I = \sum_k (r^I_k x^I_k + r^Q_k x^Q_k), \qquad
   c^Q = \sum_k (r^I_k x^Q_k - r^Q_k x^I_k)

.. math::

   E_w = \sum_k \bigl((x^I_k)^2 + (x^Q_k)^2\bigr), \qquad
   E_r = \sum_k \bigl((r^I_k)^2 + (r^Q_k)^2\bigr)

:math:`E_r` is measured once when ENABLE is set. The reported correlation is
:math:`C^I = \mathrm{sat}((c^I + 2^{15}) \ggg 16, 18)` and the same for
:math:`C^Q`, and the metric is :math:`M = (C^I)^2 + (C^Q)^2` (36 bits). The
sample is above the threshold when

.. math::

   M \cdot 2^{16} \geq \mathrm{THRESHOLD} \cdot \lfloor E_r E_w / 2^{32} \rfloor

Clusters and arrivals (sync)
----------------------------

The sync unit sees the processed samples in order. :math:`M(n)` is the metric
of sample :math:`n`, and it and the correlation are 0 for a sample before
the first processed one since detection started. Sample :math:`k` is an arrival when it is above the
threshold, :math:`M(k) > M(k-1)` and :math:`M(k) \geq M(k+1)`.

With no cluster open, a sample above the threshold opens one at
:math:`\mathit{start} = n` with :math:`\mathit{end} = n + \mathrm{CLUSTER\_SPAN}
- 1`. At sample :math:`n = \mathit{end} + 1`, if :math:`M(n) > M(\mathit{end})`
the end moves to :math:`n`, and otherwise the cluster completes with the
arrivals in :math:`\mathit{start} \ldots \mathit{end}`. After a completion at
sample :math:`n`, that sample opens a new cluster if it is above the
threshold.

The candidates are the first 8 arrivals and the strongest arrival (largest
:math:`M`, the earliest of equals). :math:`M_{max}` is the metric of the strongest
arrival. The reference arrival :math:`t` is the
earliest candidate with :math:`M(t) \cdot 2^{16} \geq \mathrm{REF\_RATIO}
\cdot M_{max}`, and the cluster's
history entry holds :math:`t`, the fraction :math:`f` of the reference arrival
(below), :math:`M_{max}`, and :math:`E_w(t)`. A cluster with no arrival is
discarded.

Refinement
----------

The fraction :math:`f` places the reference arrival :math:`t` between samples,
in units of :math:`2^{-16}` samples. It is computed when the cluster completes,
from the correlation :math:`C(t-1)`, :math:`C(t)` and :math:`C(t+1)` that the
candidate carries, and uses the three interpolator coefficients
:math:`h_0, h_1, h_2` (``HalfCoef``, 16 bits, 15 fraction bits) and the
correction table :math:`W` (``FractionCorrection``, 97 signed entries of
magnitude below :math:`2^{11}`) of the design script. For this release
:math:`(h_0, h_1, h_2) = (-6252, 22816, 16204)`.

The coefficients sum to exactly :math:`2^{15}`, so the interpolator has unity
gain at DC. Three values that are equal after the shift below then give
half-sample values equal to them, and a flat peak (equal values at the
arrival and both neighbours, as a saturated correlator gives) has five equal
magnitudes and reads :math:`f = 0`. With a gain above one both half-sample values would exceed the
centre, and the tie rule below would place such a peak half a sample early.

The three values are first shifted together, so that the CORDIC sees them
near full scale and its truncation does not bias a weak peak, and so that the
half-sample values below never saturate. With :math:`m` the largest magnitude
of their six components, the shift is :math:`s = 15 - \lfloor \log_2 m
\rfloor` for :math:`m > 0` (from 15 down to :math:`-2`), and :math:`s = 0` for
:math:`m = 0`. Below, :math:`C(k)` stands for :math:`C(k) \cdot 2^s` when
:math:`s \geq 0` and for :math:`\lfloor C(k) \cdot 2^s \rfloor` (an arithmetic
right shift) when :math:`s < 0`. Every component is then below :math:`2^{16}` in
magnitude, and the half-sample values below :math:`1.39 \cdot 2^{16}`, so the
saturation of :math:`H_{\pm}` never acts. The
correlation half a sample after and half a sample before the arrival is, for I
and Q alike,

.. math::

   H_{+} = \mathrm{sat}\bigl((h_0 C(t-1) + h_1 C(t) + h_2 C(t+1) + 2^{14})
   \ggg 15,\ 18\bigr)

.. math::

   H_{-} = \mathrm{sat}\bigl((h_2 C(t-1) + h_1 C(t) + h_0 C(t+1) + 2^{14})
   \ggg 15,\ 18\bigr)

The five magnitudes :math:`B_{-2}, B_{-1}, B_0, B_1, B_2` are those of
:math:`C(t-1)`, :math:`H_{-}`, :math:`C(t)`, :math:`H_{+}` and :math:`C(t+1)`,
from the vectoring CORDIC (W = 18, 20-bit results), so :math:`B_k` lies
:math:`k/2` samples from :math:`t`. The centre :math:`j` is 0 when
:math:`B_0 \geq B_{-1}` and :math:`B_0 \geq B_1`. Otherwise :math:`j = 1` when
:math:`B_1 > B_{-1}`, and :math:`j = -1` when not. With

.. math::

   p = B_{j+1} - B_{j-1}, \qquad q = 2(2B_j - B_{j-1} - B_{j+1})

the vertex offset is :math:`v = \min(\lfloor |p| \cdot 2^{15} / q \rfloor,
2^{14})` carrying the sign of :math:`p` when :math:`q > 0` (one division,
numerator below :math:`2^{35}`). When :math:`q \leq 0` it is 0 for
:math:`j = 0`, and :math:`2^{14}` carrying the sign of :math:`p` for
:math:`j \neq 0`, the clamp towards the larger outer magnitude, so that a
change of one LSB in a magnitude cannot move the vertex by a quarter sample. The vertex
:math:`u = j \cdot 2^{15} + v` lies within :math:`\pm 3 \cdot 2^{14}`, and the
fraction is

.. math::

   f = \begin{cases} u + W[u \gg 9] & u \geq 0 \\
   u - W[(-u) \gg 9] & u < 0 \end{cases}

which lies within :math:`\pm (3 \cdot 2^{14} - 1)` and fits 17 signed bits.
The refined time of the cluster is :math:`T = t \cdot 2^{16} + f` (48 bits,
modulo :math:`2^{48}`).

Pairing
-------

A class :math:`c` is in use when both :math:`D_c` and :math:`N_c` are
non-zero; a class not in use pairs nothing. At a completion the copied
registers give, for each class :math:`c` in use, the tolerance
:math:`\tau_c = \lfloor D_c \cdot \mathrm{DOPPLER\_TOL} / 2^{20} \rfloor + 2`,
and the ageing span :math:`S = \max_c (D_c + \tau_c)` over the classes in use
(0 with no class in use). A completion recomputes :math:`S` also when its
cluster is discarded.
The history entries are tried from the oldest. For entry :math:`e` the spacing
is :math:`d = t_{new} - t_e`, and class :math:`c` in use fits when
:math:`D_c - \tau_c \leq d \leq D_c + \tau_c`. The first entry with a fitting
class pairs, with the lowest fitting class. That entry and every later entry
leave the history and the new cluster is not stored. With no fitting entry the
new cluster is stored as the newest, after the oldest leaves (counted
unpaired) if the history held 8.

Ageing. After each processed sample :math:`n` (and its completion, if any),
with :math:`b` the start of the open cluster or :math:`n + 1` if none is open,
the oldest entry leaves and is counted unpaired when :math:`b - t_e > S`, at
most one entry per sample. The span :math:`S` is the one computed at the last
completion, or when detection started.

Scale and start. The refined time of the paired entry gives :math:`T_1`, and
that of the new cluster :math:`T_2`. With :math:`\delta = T_2 - T_1` (modulo :math:`2^{48}`, less
than :math:`2^{30}`) and :math:`D` of the paired class:

.. math::

   \mathit{step} = \lfloor \delta \cdot 2^{14} / D \rfloor, \qquad
   a = \lfloor D \cdot 2^{46} / \delta \rfloor - 2^{30}

.. math::

   \mathit{start} = T_1 + \bigl(L \cdot \mathit{step} \ggg 14\bigr)
   + \bigl(K \cdot a \ggg 14\bigr) \pmod{2^{48}}

.. math::

   \mathit{rot} = \bigl(\mathrm{CARRIER} \cdot (\mathit{step} - 2^{30})\bigr)
   \ggg 28 \pmod{2^{32}}

where :math:`\mathit{step}` is unsigned with 30 fraction bits, :math:`a` and
:math:`K` (REPLICA_K) are signed, and :math:`L` is the class offset. The
record carries the class, the sequence number, :math:`T_1`,
:math:`\mathit{step}`, :math:`a`, :math:`\mathit{start}`, :math:`\mathit{rot}`,
:math:`N`, the two strongest metrics (first chirp, second chirp) and
:math:`E_w` of the first chirp's reference arrival.

Resampling (resamp)
-------------------

Output sample :math:`j = 0 \ldots N-1` lies at the position
:math:`P_j = \mathit{start} \cdot 2^{14} + j \cdot \mathit{step}` (62 bits, 30
fraction bits, modulo :math:`2^{62}`). Its integer part :math:`i` (bits 61:30)
is a sample count and its fraction :math:`\mu` is bits 29:14 (16 bits,
truncated). The Farrow filter has :math:`T` taps and order :math:`Q` (from the
design script), coefficients :math:`C_{m,k}` of 16 bits with 14 fraction bits,
and reads the samples :math:`x_k = s_{i - T/2 + 1 + k}` for
:math:`k = 0 \ldots T-1`. For I and Q alike:

.. math::

   w_m = \bigl(\textstyle\sum_k C_{m,k} x_k + 2^{9}\bigr) \ggg 10

.. math::

   y_Q = w_Q, \qquad y_m = w_m + \bigl((y_{m+1} \cdot \mu + 2^{15}) \ggg 16\bigr)

and the interpolated sample is :math:`v = \mathrm{sat}((y_0 + 8) \ggg 4, 16)`.
The coefficients include the factor :math:`1/G` of the rotator's CORDIC gain.

Rotation (out)
--------------

Sample :math:`j` is rotated by the angle :math:`\theta_j = j \cdot
\mathit{rot}` (modulo :math:`2^{32}`) with the CORDIC in rotation mode on
:math:`(4 v^I, 4 v^Q)` (W = 18), and each output is
:math:`\mathrm{sat}((o + 2) \ggg 2, 16)`.
