Hakea-RSP specification
=======================

Hakea-RSP has two datapaths on one 400 MHz clock. The request path takes
host requests from a queue, fetches one virtual-array row per request and
turns it into up to four Capon peaks on an array of complex fused
multiply-add lanes. The corrector path removes DC and quadrature imbalance
from 16 interleaved receive channels and estimates its own coefficients in
the background. The paths share only the register block and the
special-function unit.

This document defines every arithmetic result bit for bit, the schedules and
the latency bound. The ports, registers and record layout are in the
interface document. Sizes are the package parameters of ``hk_pkg``. We write
``M`` for ``HK_SUB_LEN``, ``L`` for ``HK_LANES``, ``S`` for
``HK_SNAPSHOTS``, ``A`` for ``HK_ANGLES`` and ``C = A / L`` for the angle
chains per lane.

.. list-table:: Sizes
   :header-rows: 1

   * - Parameter
     - Production
     - Proof size
   * - ``HK_ROW_LEN``
     - 48
     - 8
   * - ``HK_SUB_LEN`` (M)
     - 16
     - 4
   * - ``HK_SNAPSHOTS`` (S)
     - 33
     - 5
   * - ``HK_LANES`` (L)
     - 8
     - 2
   * - ``HK_ANGLES`` (A)
     - 128
     - 8
   * - ``HK_PEAKS``
     - 4
     - 4
   * - ``HK_QUEUE_DEPTH``
     - 32
     - 4
   * - ``HK_CHANNELS``
     - 16
     - 16

The proof size is selected with the define ``HK_PROOF_SIZE``. For the layout
of one unit alone, the defines ``HK_LAYOUT_LANES``, ``HK_LAYOUT_CHANNELS``,
``HK_LAYOUT_SUB_LEN`` and ``HK_LAYOUT_ANGLES`` set ``L``, ``M`` and ``A``
of the production size and ``HK_CHANNELS`` of either size. Every size must
keep the rules below, and lint, elaboration and synthesis stop with a
message where one is broken:

- ``M`` is a power of two of at least 4. The averaging scales by ``1/M``
  as a power of two.
- ``A * M`` is at most 4,096, the reach of the 12-bit ``TAB_ADDR`` index.
- ``HK_CHANNELS`` is at most 16, the reach of the 4-bit channel number.
- ``L`` is a power of two and at least 2 in ``hk_cov``, ``hk_chol`` and
  ``hk_spec``, whose banks are selected by lane bits. ``hk_cfma`` alone
  also builds with one lane.

The units also check their own schedules, so not every size that keeps
these rules builds. ``hk_chol_factor`` refuses ``M = 4`` with eight lanes,
for example. Besides the production and proof sizes, the tests run the
reduced sizes at which ``make pnr`` lays out units: ``hk_iqc`` and the
register block with two channels (``iqc_two``, ``ctl_channels``),
``hk_cfma`` with one lane (``cfma_one``), ``hk_cov`` and ``hk_chol`` with
an 8-element subarray (``cov_sub8``, ``chol_sub8``), and
``hk_chol_subst`` alone with four lanes and 64 angles (``chol_subst``).

Conventions
-----------

Local parameters of the RTL are upper case with underscores (``FACTOR_AW``),
and assertion and cover labels are CamelCase without a prefix
(``QueueNoOverflow``, ``IqcSwap``).

Number formats
--------------

binary16 and binary32 are the IEEE 754 formats. A complex binary16 value is
32 bits with the real part in bits 15:0. A complex binary32 value is 64 bits
with the real part in bits 31:0. Every rounding is round to nearest, ties to
even. Subnormal inputs and results are kept in full, and nothing is flushed
to zero. Every NaN result is the canonical quiet NaN, ``0x7fc00000`` in
binary32 and ``0x7e00`` in binary16, whatever the NaN operands were. An
overflowing result is an infinity of the result's sign.

We use these scalar operations throughout.

``RNE32(v)`` and ``RNE16(v)``
   The exact real value ``v`` rounded once to binary32 or binary16.

``H(x)``
   A binary32 ``x`` rounded to binary16 with ``RNE16``. Infinity stays
   infinity, NaN gives ``0x7e00``, and a magnitude that rounds above 65504
   gives infinity. ``Hc`` applies ``H`` to both parts of a complex value.

``F(h)``
   A binary16 value widened to binary32. It is exact.

``ADD(p, q, k)``
   ``RNE32((p + q) * 2^k)`` for binary32 ``p`` and ``q`` and an integer
   ``k``. The sum is exact before the single rounding. An exact zero sum of
   operands of opposite sign gives +0, and the sum of two zeros of one sign
   keeps that sign. A NaN operand or the sum of opposite infinities gives
   NaN.

``RECIP(x)`` and ``RSQRT(x)``
   The correctly rounded binary32 ``1/x`` and ``1/sqrt(x)``. ``RECIP`` of
   ±0 is ±infinity, of ±infinity is ±0, and of a subnormal is the rounded
   reciprocal (infinity when it overflows). ``RSQRT`` of +0 is +infinity,
   of -0 is -infinity, of +infinity is +0, of any other negative number is
   NaN, and of NaN is NaN.

Lane arithmetic
---------------

Real unit
~~~~~~~~~

A lane has two real units. Each computes

``r = RNE32(s1*a*b + s2*c*d + e)``

with binary16 ``a``, ``b``, ``c``, ``d``, a binary32 addend ``e`` and signs
``s1``, ``s2`` of +1 or -1. The products are exact and the three-term sum is
rounded once. Special cases follow IEEE 754 fused multiply-add extended to
two products:

* A product is NaN when either factor is NaN or it is zero times infinity.
  The result is NaN when any factor or ``e`` is NaN, a product is zero
  times infinity, or the finite-or-infinite terms include infinities of
  opposite signs.
* Otherwise, if any term is infinite, the result is that infinity.
* Otherwise the exact sum is rounded. When the exact sum is zero the result
  is -0 only if all three terms are zeros of negative sign (a product's sign
  is the product of ``s`` and the factor signs). Every other exact zero is
  +0.
* A nonzero exact sum that rounds to zero keeps its sign.
* A rounded magnitude at or above ``2^128 * (1 - 2^-25)`` gives infinity.

Status bits
~~~~~~~~~~~

Each lane result carries two status bits, each the OR over the two real
units. There is no overflow status. Two binary16 products are below
``2^33``, far under half an ulp of the largest binary32 value, so finite
terms never round to infinity.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - invalid
     - a product is zero times infinity, or the terms include infinities of
       opposite signs (NaN operands alone do not set it)
   * - nan
     - the result is NaN

Operations
~~~~~~~~~~

A lane operation carries complex binary16 ``x`` and ``y``, complex binary32
``e`` and an opcode. The opcode maps them to the real units as below, where
``xr``, ``xi`` are the parts of ``x`` and so on. A term written ``0*0``
uses +0 for both factors and a + sign.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Meaning
     - Real part
     - Imaginary part
   * - ``LOP_MAC``
     - ``e + x*y``
     - ``xr*yr - xi*yi + er``
     - ``xr*yi + xi*yr + ei``
   * - ``LOP_MACC``
     - ``e + x*conj(y)``
     - ``xr*yr + xi*yi + er``
     - ``xi*yr - xr*yi + ei``
   * - ``LOP_NMACC``
     - ``e - x*conj(y)``
     - ``-xr*yr - xi*yi + er``
     - ``-xi*yr + xr*yi + ei``
   * - ``LOP_SQMAG``
     - ``e + |x|^2``
     - ``xr*xr + xi*xi + er``
     - ``0*0 + 0*0 + ei``
   * - ``LOP_SCALE``
     - ``e + x*yr``
     - ``xr*yr + 0*0 + er``
     - ``xi*yr + 0*0 + ei``
   * - ``LOP_SCALE2``
     - ``e + x*(yr + yi)``
     - ``xr*yr + xr*yi + er``
     - ``xi*yr + xi*yi + ei``

The lane is six stages. An operation issued in cycle t gives its result in
cycle t+6 for every operand class. There is no stall. The owner tag and the
destination index of the operation come back with its result unchanged.

Where a real unit is compared with SoftFloat's binary32 ``mulAdd(a, b, e)``
the second product is -0 (for example ``c = -0``, ``d = +0``, ``s2 = +1``),
which leaves every ``mulAdd`` result unchanged, including the sign of zero.

Request path
------------

Queue and fetch
~~~~~~~~~~~~~~~

The host stages a row address and then pushes a request with a second word
that holds the range cell and the loading factor ``lambda`` (binary16). An
accepted push takes the next 16-bit sequence tag, which starts at 0 after
reset and increments by one per accepted push. The push rules, the staged
address valid bit and the queue enable bit are in the interface document.

``hk_snap`` pops the queue head when it starts a fetch. It starts a fetch
only when no other row is being fetched or is waiting for the lanes, a row
buffer is free, and the request on the lanes has at most ``HK_FETCH_LEAD``
(192) cycles of lane work left. The remaining lane work is an exact
countdown kept by ``hk_chol``, and an idle lane array counts as zero. A row
is ``HK_ROW_BURSTS`` INCR bursts of ``HK_BURST_BEATS`` 128-bit beats (three
bursts of four beats at production size, one burst of two beats at proof
size), at consecutive addresses from the row address. At most
``HK_MAX_READS`` (4) bursts are outstanding. Data is accepted in order on
one ID. Beat ``b`` holds row elements ``4b`` to ``4b+3``, element ``4b`` in
bits 31:0.

Calibration
~~~~~~~~~~~

Each row element ``u`` is multiplied by its calibration coefficient ``g``
(complex binary16, one per element index, written by the host):

``x.re = RNE16(ur*gr - ui*gi)``, ``x.im = RNE16(ur*gi + ui*gr)``

Both products are exact and each part is rounded once, with the zero, NaN
and infinity rules of the real unit applied to the two-product sum and the
result rounded to binary16. The request's ``row_nonfinite`` flag is set when
any part of any calibrated element is infinite or NaN. Its ``read_error``
flag is set when any beat of its row has a response other than OKAY. The
data of such a beat is used as it is. Neither flag changes the schedule.
After reset every calibration coefficient is 1 + 0i (``0x00003c00``).

Covariance
~~~~~~~~~~

Snapshot ``s`` (0 to S-1) is the calibrated elements ``x[s]`` to
``x[s+M-1]``. ``hk_cov`` keeps the ``E = M(M+1)/2`` upper-triangle elements
``R(m,n)``, ``m <= n``, numbered row-major (``k = m*M - m(m-1)/2 + n - m``).
Element ``k`` lives in lane bank ``k mod L`` at slot ``floor(k / L)``. Each
element is the chain, for ``s`` ascending from 0 to S-1, starting from
``+0 + i*(+0)``:

``R(m,n) = LOP_MACC(x = x[s+m], y = x[s+n], e = R(m,n))``

The issue period is ``P_C = max(ceil(E/L), HK_LANE_LOOP)``, 17 at production
size and 9 at proof size. In cycle ``q`` (0 to P_C-1) of snapshot ``s``'s
period, lane ``l`` issues element ``q*L + l`` if ``q < ceil(E/L)`` and that
element exists. The phase issues for ``S * P_C`` cycles (561 at production
size).

Forward-backward averaging, loading and scaling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These steps use a binary32 datapath in ``hk_cov``, not the lanes. With
``m' = M-1-m``:

1. Averaged diagonal ``d(m) = ADD(R(m,m).re, R(m',m').re, -1)`` for every
   ``m``.
2. Trace ``T``, the chain ``T = ADD(T, d(m), 0)`` for ``m`` ascending from
   0, starting from +0.
3. Load ``Ld = RNE32(lambda * T * 2^-log2(M))``, with the product exact and
   one rounding. A NaN ``lambda`` or ``T`` or zero times infinity gives NaN.
4. Largest loaded diagonal ``G = max over m of ADD(d(m), Ld, 0)``. It is NaN
   if any of them is NaN.
5. Scale exponent ``e``. If ``G`` is finite and greater than zero,
   ``e = floor(log2(G))`` (for a subnormal ``G`` this is below -126).
   Otherwise ``e = 0`` and the request's ``scale_invalid`` flag is set.
6. Loading floor ``Fl = RNE32(Ld * 2^-e)``. If ``Fl`` is not finite or is
   below ``2^-28``, ``Fl = 2^-28`` (``0x31800000``). The lower limit keeps
   the reciprocal square root of a clamped pivot within the binary16 range.
7. Each mirror pair, ``(m,n)`` and ``(n',m')``, is one step that reads both
   raw elements and writes the same value ``v`` to both. Off the diagonal,
   per real part, ``v = ADD(R(m,n), R(n',m'), -(e+1))``. On the diagonal
   ``v.re = ADD(d(m), Ld, -e)`` and ``v.im = +0``. Elements with
   ``m + n = M-1`` are their own partners. There are
   ``HK_MIRROR_STEPS`` (72) steps, and no step reads an element that
   another step has written, so their order does not change the result.

The normalized matrix ``An`` is the result of step 7. The exponent ``e``
and the floor ``Fl`` travel with the request.

Cholesky factorization
~~~~~~~~~~~~~~~~~~~~~~

``hk_chol`` factors ``An = U^H U`` with ``U`` upper triangular, in place in
the covariance store, for ``j`` from 0 to M-1:

1. Pivot ``p = A(j,j).re``. If ``p >= 2^-28`` is false (below that,
   zero, negative or NaN), ``p = Fl`` and the ``pivot_clamp`` flag is set.
   Every pivot used is then at least ``2^-28``, so ``r_j`` is at most
   ``2^14`` and its binary16 parts are finite.
2. ``r_j = RSQRT(p)``, ``rh_j = H(r_j)``,
   ``rl_j = RNE16(r_j - F(rh_j))``, where the difference is exact and an
   exact zero difference gives +0. An infinite pivot gives ``r_j = +0`` and
   both parts +0.
3. Scale row ``j``, for every ``n > j``:
   ``U(j,n) = Hc(LOP_SCALE2(x = Hc(A(j,n)), y = (rh_j, rl_j), e = (-0, -0)))``.
4. Trailing update, for every ``j < m <= n``:
   ``A(m,n) = LOP_NMACC(x = U(j,n), y = U(j,m), e = A(m,n))``.

Each element receives its updates in ascending ``j``, so the result does not
depend on the order of the updates within one column. The factor store
keeps ``U(j,n)`` in binary16 for ``j < n`` and the pair ``(rh_j, rl_j)``
for every ``j``.

Forward substitution
~~~~~~~~~~~~~~~~~~~~

For every angle ``a`` with steering vector ``w_a`` (M complex binary16
values) the chain solves ``U^H z = w_a`` and sums ``|z|^2``:

.. code-block:: text

   den = +0 + i*(+0)
   for i in 0 .. M-1:
       acc = F(w_a[i])                      (both parts)
       for k in 0 .. i-1:
           acc = LOP_NMACC(x = z[k], y = U(k,i), e = acc)
       z[i] = Hc(LOP_SCALE2(x = Hc(acc), y = (rh_i, rl_i), e = (-0, -0)))
       den  = LOP_SQMAG(x = z[i], e = den)
   d[a] = den.re

Row ``i`` is ``i`` accumulate steps, one scale step and one magnitude step,
so a chain is ``HK_SUB_STEPS = M(M-1)/2 + 2M`` steps (152 at production
size). Angle ``a`` is chain ``a mod C`` of lane ``floor(a / C)``. Every lane
runs the same step in lockstep, so each step uses one factor entry for all
lanes. A step lasts ``P_S = max(C, HK_LANE_LOOP)`` cycles (16 at production
size, 9 at proof size), and in cycle ``c`` of a step each lane issues its
chain ``c``.

Spectrum and peaks
~~~~~~~~~~~~~~~~~~

The Capon power of angle ``a`` is ``2^e / d[a]``. A NaN ``d[a]`` sets the
``den_nan`` flag. Angle ``a`` is a peak when ``d[a]`` is not NaN and, for
each neighbour ``b`` in ``{a-1, a+1}`` that exists (0 <= b < A) and is not
NaN, ``d[a] < d[b]``, or ``d[a] = d[b]`` and ``b > a``. So the first angle
of a flat minimum is the peak, and the first and last angles can be peaks.
Comparisons are of numeric values (+0 equals -0).

The peaks are sorted by ``d`` ascending, equal ``d`` by angle ascending, and
the first ``HK_PEAKS`` (4) are reported with
``power = RNE32(RECIP(d[a]) * 2^e)``. The peak count is the number reported
(0 to 4). Unused peak slots have angle ``0xffff`` and power ``0x00000000``.

Result record and flags
~~~~~~~~~~~~~~~~~~~~~~~

Each request gives one 32-byte record with its tag, cell, flags, peak count,
scale exponent ``e`` and peaks. The layout is in the interface document. The
flags are:

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 0
     - ``row_nonfinite``
     - a calibrated element has an infinite or NaN part
   * - 1
     - ``read_error``
     - a beat of the row had a response other than OKAY
   * - 2
     - ``pivot_clamp``
     - a pivot was clamped to the loading floor
   * - 3
     - ``den_nan``
     - a Capon denominator was NaN
   * - 4
     - ``scale_invalid``
     - the largest loaded diagonal ``G`` was not finite and positive
   * - 5
     - ``lane_invalid``
     - a lane operation of the request set its invalid status
   * - 6
     - reserved
     - never, reads as zero
   * - 7
     - ``lane_nan``
     - a lane operation of the request returned NaN

A flagged request runs the same schedule as any other and writes its
record. Records leave in tag order.

Schedules and latency
---------------------

Lane ownership
~~~~~~~~~~~~~~

Exactly one unit owns the lanes. ``hk_cov`` takes them when it starts a
covariance, which needs a full row buffer, an idle lane array and a result
credit. It hands them to ``hk_chol`` when the normalized matrix is written,
and ``hk_chol`` hands them back when it has issued the last substitution
operation. Results still in flight reach the issuing unit by their owner
tag. There are ``HK_RESULT_SLOTS`` (2) credits. One is taken when a
covariance starts and returned when that request's record WLAST is
accepted, so a full ring stalls requests before their lane work and never
in the middle of it.

Phase lengths
~~~~~~~~~~~~~

Every phase has a fixed length that does not depend on the data. The
package holds them, and each unit asserts that it keeps its own.

.. list-table::
   :header-rows: 1

   * - Phase
     - Constant
     - Definition
   * - wait for the lanes
     - ``HK_FETCH_LEAD``
     - at most 192 cycles from row ready to covariance start
   * - calibrate the last beat
     - ``HK_CAL_CYCLES``
     - last R beat to row ready
   * - covariance
     - ``HK_COV_CYCLES``
     - ``S * P_C`` issue cycles plus the lane latency and write-back
   * - averaging, loading, scaling
     - ``HK_FB_CYCLES``
     - two diagonal passes and the mirror steps
   * - Cholesky
     - ``HK_CHOL_CYCLES``
     - ``M - 1`` columns of ``HK_CHOL_COL_CYCLES``, plus ``HK_SFU_LAT + 6``
       for the first pivot and the last reciprocal root
   * - substitution
     - ``HK_SUB_CYCLES``
     - ``HK_SUB_STEPS * P_S`` issue cycles plus the lane latency
   * - peaks and powers
     - ``HK_SPEC_CYCLES``
     - last denominator to record ready
   * - record write
     - ``HK_WRITE_CYCLES``
     - record ready to WLAST with WREADY high

The lane occupancy of one request is
``HK_LANE_WORK = HK_COV_CYCLES + HK_FB_CYCLES + HK_CHOL_CYCLES + S_I``,
where ``S_I = HK_SUB_STEPS * P_S``. The countdown that gates fetches is
loaded with it when a covariance starts.

Latency bound
~~~~~~~~~~~~~

With the ring not full, the write channel ready and the write response of
the previous record back within 64 cycles of its WLAST, the cycles from the R
beat with RLAST of a request's last burst to the W beat with WLAST of its
record are at most

``HK_LATENCY_BOUND = HK_FETCH_LEAD + HK_CAL_CYCLES + HK_COV_CYCLES +
HK_FB_CYCLES + HK_CHOL_CYCLES + HK_SUB_CYCLES + HK_SPEC_CYCLES +
HK_WRITE_CYCLES``

The write response matters because the writer has one record in flight, so
a late response holds the next record's address. That record's credit then
returns late, which can hold the covariance start of a later request. The same formula holds at proof size with the proof-size
constants. The requirement is 4,600 cycles at production size, and a request period of
4,800 cycles with a full queue, a 64-cycle memory and four reads
outstanding.

Special-function unit
---------------------

``hk_sfu`` computes ``RECIP`` and ``RSQRT`` with one issue per cycle and a
result exactly ``HK_SFU_LAT`` cycles after issue for every input. It has
three requesters in fixed priority: ``hk_chol``, then ``hk_spec``, then the
corrector solver, which issues only in cycles that neither of the others
uses. ``hk_chol`` and ``hk_spec`` never issue in the same cycle, because
``hk_spec`` issues its four reciprocals at a fixed offset after its last
denominator, when the lanes run the next request's covariance.

Corrector
---------

Ingest and correction
~~~~~~~~~~~~~~~~~~~~~

Samples arrive one per cycle at most, channel by channel in the order 0 to
``HK_CHANNELS - 1``, with gaps allowed. The first sample after reset sets the
expected channel. After a sample the next channel is expected, and after the
last channel it is channel 0. A sample whose channel is not the expected one
sets the sticky sequence error, counts it, and the ingest resynchronizes to
the received channel. The chirp marker is taken only on a channel 0 sample
and is ignored on any other.

A layout build of ``hk_iqc`` with fewer channels (``HK_LAYOUT_CHANNELS``, 2
to 16) can receive a channel index at or above ``HK_CHANNELS``. Such an
index is never expected, so it is a sequence error unless it is the first
sample after reset, and channel 0 is expected after it. Its sample is
corrected with the reset coefficients and never enters a window, and
``coef_o`` shows the reset coefficients for it.

The corrector has four register stages counting the input register. A sample
on the ADC ports in cycle t is offered on the stream in cycle t+4. With the
active coefficients of its channel (``c_iq``, ``c_qq`` signed 18-bit with 14
fraction bits, ``dc_i``, ``dc_q`` signed 16-bit):

* ``dI = xI - dc_i`` and ``dQ = xQ - dc_q``, exact 17-bit values.
* ``yI = sat16(dI)``.
* ``yQ = sat16(floor((c_iq*dI + c_qq*dQ + 2^13) / 2^14))``.

``sat16`` clamps to -32768 to 32767. When correction is disabled
``yI = xI`` and ``yQ = xQ``. After reset every channel has ``c_iq = 0``,
``c_qq = 2^14`` and zero offsets.

Stream output
~~~~~~~~~~~~~

``tdata`` holds ``yQ`` in bits 31:16 and ``yI`` in bits 15:0, and ``tuser``
holds the channel in bits 3:0 and the chirp marker in bit 4. The marker bit
is 0 on samples of channels other than 0. An offered beat
stays valid and stable until it is accepted. A sample that reaches the
output stage while the previous beat is still held is discarded, counted and
flagged. If the held beat is accepted in the same cycle, the new sample
takes its place and nothing is discarded.

Moment windows
~~~~~~~~~~~~~~

While estimation is enabled the corrector sums, per channel, ``xI``, ``xQ``,
``xI^2``, ``xQ^2`` and ``xI*xQ`` of the raw samples as exact integers over a
window of ``N = 2^W`` frames, W from 14 to 18. A window starts at a channel
0 sample and captures W from its register at that moment. It ends with the
last channel's sample of its last frame. Its sums and W then move to the solver
buffer, and the next window starts at the next channel 0 sample.

A sequence error discards the window in progress for every channel, and a
new window starts at the first channel 0 sample at or after the sample
that raised the error. So every channel of a solved window has exactly N
samples. Clearing the estimation enable also discards the window in
progress. The first window after reset starts at a channel 0 sample.

Solver
~~~~~~

The solver runs in ``hk_sfu`` on the buffered sums, channel by channel,
with its W. With ``S_I``, ``S_Q``, ``S_II``, ``S_QQ``, ``S_IQ`` the sums
and all integer arithmetic exact:

1. ``V_I = N*S_II - S_I^2``, ``V_Q = N*S_QQ - S_Q^2``,
   ``C = N*S_IQ - S_I*S_Q``.
2. Reject ``REJ_ZERO_VAR`` if ``V_I = 0`` or ``V_Q = 0``.
3. Reject ``REJ_GAIN`` if ``4*V_Q < V_I`` or ``V_Q > 4*V_I``.
4. ``vI = RNE32(V_I) * 2^-2W``, ``vQ = RNE32(V_Q) * 2^-2W``,
   ``c = RNE32(C) * 2^-2W``. The scaling is exact.
5. ``D = RNE32(vI*vQ - c*c)`` with exact products and one rounding.
6. Reject ``REJ_DET`` if ``D`` is not finite or not greater than zero.
7. ``r = RSQRT(D)``. Reject ``REJ_DET`` if ``r`` is not finite or not
   greater than zero.
8. ``c_iq = RNE32(-c*r)`` and ``c_qq = RNE32(vI*r)``.
9. Reject ``REJ_PHASE`` if ``|c_iq| > tan 40 degrees``, compared as binary32
   with ``0x3f56cf3c``.
10. The fixed-point coefficients are ``c_iq * 2^14`` and ``c_qq * 2^14``
    rounded to the nearest integer, ties to even, and saturated to 18 bits.
11. ``dc_i = floor((S_I + 2^(W-1)) / 2^W)`` and likewise ``dc_q``.

The first failing check gives the reject reason. A rejected channel keeps
its active values. When all ``HK_CHANNELS`` channels (16) are solved the set becomes pending,
with a mask of the accepted channels, and the last reason of every channel
is readable. A set with every channel rejected still becomes pending with an
empty mask, and its swap is counted. A set solved while another is pending replaces it and sets the
sticky overrun bit. The solver finishes within 8,192 cycles of its start,
because the request path leaves it all but about 20 cycles of each request,
and that is far less than the shortest window of ``2^18`` cycles.

Coefficient swap
~~~~~~~~~~~~~~~~

The pending set moves to the active registers in the cycle in which a
chirp-marked channel 0 sample is in the input register, so that sample and
every later one use it. Only the channels in the mask change. The swap
happens whether or not correction is enabled. Coefficients never change at
any other time.

Reset
-----

There is one clock and one reset. The asynchronous reset is released
through a two-flop synchronizer, so the block leaves reset two clock edges
after ``rst_ni`` rises. Reset abandons every request, transaction and
window in flight. While the internal reset is asserted no port accepts a
transfer, and ADC samples are ignored. The register values after reset are
in the interface document.
