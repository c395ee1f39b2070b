..
   ==========================================================================
   datapath.rst : arithmetic of the acquisition datapath
   ==========================================================================

=======================================
Springbok-ACQ Datapath Arithmetic
=======================================

This section defines every arithmetic step from the stored sample to the
job record, so that a transaction model reproduces each record bit for bit.
Sizes are given with the symbols of the package: ``N`` FFT points, ``N_P =
N/2`` samples per primary-code period, ``W`` the window size and ``S =
log2 N`` the number of radix-2 stages. The full size has ``N = 32768``; the
layout size has ``N = 4096``.

Throughout, ``>>>`` is an arithmetic right shift (floor), ``bl(v)`` is the
bit length of an unsigned integer (``bl(0) = 0``, ``bl(1) = 1``,
``bl(5) = 3``), and ``round(x)`` rounds half away from zero. Integers are
exact unless a width is stated.

1. Samples
==========

1.1 Encoding
------------

A front-end sample is a pair of 4-bit unsigned codes ``cI`` and ``cQ``. Its
value is ``x = (2 cI - 15) + j (2 cQ - 15)``, so each component is an odd
integer from -15 to 15.

A stored sample occupies one byte, ``{cQ[3:0], cI[3:0]}``. In the offload
build sample ``s`` of a snapshot lies at byte address ``base + s``. In the
receiver build sample ``s`` of a slot is the ``s``-th sample captured into
it, and a joined snapshot continues from the last sample of slot 0 into the
first sample of slot 1.

2. Resampler
============

2.1 Position
------------

Each Doppler bin ``b`` of a job has a rate word ``r_b = (r0 + b dr) mod
2^32`` and a carrier word ``f_b = (f0 + b df) mod 2^32``. The rate word is
unsigned with 30 fractional bits and gives input samples per output sample.
A legal rate lies in ``[2^30, 2^31)``.

The position of output sample ``j`` of bin ``b`` is the exact integer::

    P(j) = start * 2^30 + j * r_b

where ``start`` is the descriptor's first input sample. The integer part is
``m = P >> 30`` and the interpolation phase is ``u = P[29:18]``, the top 12
bits of the fraction.

2.2 Interpolation
-----------------

The resampler is a cubic Farrow structure with Catmull-Rom coefficients.
For each component separately, with ``x(-1) = x[m-1]``, ``x(0) = x[m]``,
``x(1) = x[m+1]`` and ``x(2) = x[m+2]``, the doubled coefficients are
integers::

    a0 = 2 x(0)
    a1 = x(1) - x(-1)
    a2 = 2 x(-1) - 5 x(0) + 4 x(1) - x(2)
    a3 = 3 x(0) - x(-1) - 3 x(1) + x(2)

and the Horner steps keep 8 fractional bits between products::

    h3 = a3 * u
    v2 = (h3 >>> 4) + a2 * 2^8
    h2 = v2 * u
    v1 = (h2 >>> 12) + a1 * 2^8
    h1 = v1 * u
    v0 = (h1 >>> 12) + a0 * 2^8
    y  = (v0 + 16) >>> 5

``y`` is the interpolated value times 16. It never exceeds 300 in
magnitude, so it fits 10 signed bits.

3. Carrier Removal
==================

3.1 NCO
-------

The carrier phase of output sample ``j`` of bin ``b`` is ``phi(j) = (j f_b)
mod 2^32``, so every bin starts with phase zero at its first output sample.
The table index is ``a = phi[31:24]``, and the table holds::

    C[a] = round(127 cos(2 pi a / 256))
    S[a] = round(127 sin(2 pi a / 256))

3.2 Mixer
---------

The mixer multiplies by ``exp(-j 2 pi phi / 2^32)``::

    z_re = y_re C[a] + y_im S[a]
    z_im = y_im C[a] - y_re S[a]

Both components fit 17 signed bits and are below ``2^16`` in magnitude.

3.3 Blocks
----------

Block ``k`` of bin ``b`` is the FFT frame whose element ``e`` (``0 <= e <
N``) is ``z(k N_P + e)``. Consecutive blocks overlap by ``N_P`` samples. A
forward frame of a signal block has input exponent 0.

4. Replicas
===========

4.1 Code store
--------------

A code set holds one primary code of 10,230 chips and one secondary code of
1 to 100 chips. A chip bit of 0 stands for +1 and a bit of 1 for -1.

4.2 Replica frame
-----------------

Replica element ``i`` for ``0 <= i < N_P`` takes primary chip ``c =
floor(i * 10230 / N_P)`` and equals ``+65536`` or ``-65536`` on the real
component. Elements ``N_P`` to ``N - 1`` and every imaginary component are
zero. The input exponent is 0. Replica and noise-code frames always use the
safe schedule (section 5.4), so their spectra do not depend on a retry or on
another context.

5. FFT
======

5.1 Order
---------

The transform is a decimation-in-frequency FFT of ``S`` radix-2 stages,
grouped into radix-2^2 pairs. Input arrives in natural order, four
elements a cycle, with cycle ``c`` lane ``l`` carrying element ``4c + l``.
Output leaves in bit-reversed order, with cycle ``c`` lane ``l`` carrying
element ``bitrev_S(4c + l)``. The arithmetic below is stated on positions
of an in-place array ``x[0..N-1]``; position ``p`` holds output element
``bitrev_S(p)`` at the end.

5.2 Stages
----------

Stage pair ``q`` (``q = 0, 1, ...`` while ``2q + 1 < S``) covers stages
``s = 2q`` and ``s + 1`` on sub-blocks of ``M = N / 4^q`` positions. For
each sub-block starting at ``g`` and each ``i < M/2``:

1. First stage: ``t0 = x[g+i] + x[g+i+M/2]`` and ``t1 = x[g+i] -
   x[g+i+M/2]``, each followed by the scaling of section 5.3 with bit
   ``s`` of the schedule. ``t0`` goes to position ``g+i`` and ``t1`` to
   ``g+i+M/2``.
2. Trivial rotation: positions ``g + i`` with ``3M/4 <= i < M`` are
   multiplied by ``-j`` (forward) or ``+j`` (inverse). Multiplication by
   ``-j`` maps ``(re, im)`` to ``(im, -re)`` and by ``+j`` to ``(-im,
   re)``. A negated component saturates (section 5.3).
3. Second stage: the same butterfly at distance ``M/4`` within each half,
   with schedule bit ``s + 1``.
4. Twiddle: position ``g + Q M/4 + n`` (quarter ``Q``, ``0 <= n < M/4``)
   is multiplied by ``W(t)`` with angle index ``t = (n * E[Q] * N/M) mod
   N`` and ``E = [0, 2, 1, 3]``. The twiddle is skipped when ``M = 4``,
   where every index is zero.

When ``S`` is odd the last stage ``s = S - 1`` is a lone radix-2 butterfly
on adjacent positions with no twiddle.

5.3 Rounding and saturation
---------------------------

Butterfly outputs are computed exactly. With schedule bit 1 an output ``v``
becomes ``(v + 1) >>> 1``; with bit 0 it stays ``v``. The result is then
saturated to the 18-bit range ``[-131072, 131071]``.

The twiddle table holds ``WR[t] = round(65536 cos(2 pi t / N))`` and
``WI[t] = round(65536 sin(2 pi t / N))``. The forward coefficient is ``w =
WR[t] - j WI[t]`` and the inverse coefficient ``w = WR[t] + j WI[t]``. A
product ``(a_re + j a_im)(w_re + j w_im)`` is formed exactly, and each
component becomes ``(v + 32768) >>> 16``, saturated to 18 bits. A twiddle
with ``t = 0`` therefore leaves its input unchanged, and one with ``t =
N/4`` equals the exact rotation.

Every saturation that changes a value sets the frame's overflow flag.

5.4 Schedules and exponents
---------------------------

Bit ``s`` of a schedule scales stage ``s``. The package defines three
schedules.

.. table:: FFT scaling schedules

   ========== ============================ ============ ============
   Schedule   Stages scaled                Full size    Layout size
   ========== ============================ ============ ============
   Forward    even ``s``, last odd ``s``   ``0x7555``   ``0xD55``
   Inverse    even ``s``                   ``0x5555``   ``0x555``
   Safe       every stage                  ``0x7FFF``   ``0xFFF``
   ========== ============================ ============ ============

The forward schedule keeps the noise of a signal block near 4-bit full
scale clear of saturation. The output exponent of a frame is its input
exponent plus the number of scaled stages. Exponents are unsigned and never exceed 66, so they fit the
7-bit exponent field. The safe schedule cannot saturate when no input component
exceeds 65,536 in magnitude, which holds for every frame the engine builds.

6. Spectrum Products
====================

6.1 Recorded maxima
-------------------

Whenever a forward frame is written into a spectrum buffer, the writer
records ``m = max over the frame of max(|re|, |im|)``, an 18-bit unsigned
value.

6.2 Product
-----------

For every element ``k`` of the signal spectrum ``X`` (exponent ``eX``,
maximum ``mX``) and a code spectrum ``C`` (exponent ``eC``, maximum
``mC``)::

    D[k] = X[k] conj(C[k])            data channel and noise pass
    P[k] = -j X[k] conj(C[k])         pilot channel

Both are exact. The shift is ``sh = max(0, bl(mX) + bl(mC) + 1 - 16)`` and
each component ``v`` becomes ``(v + 2^(sh-1)) >>> sh`` when ``sh > 0``. No
component then exceeds 65,536 in magnitude. The inverse frame receives
element ``k`` at natural position ``k``, with input exponent ``eX + eC +
sh``, and its output ``R[n]`` has the exponent ``eR`` of section 5.4.

For ``n < N_P``, ``R[n]`` is the correlation of the block with the code
period that starts at block sample ``n``, called code phase ``n``.

7. Window
=========

A job's window starts at phase ``w0`` and holds ``W = 2^log2_w`` phases.
Lag ``n`` of an inverse frame is kept when ``n < N_P`` and ``j = (n - w0)
mod N_P < W``, and ``j`` is its window index. The window may wrap the code
period. Kept lags reach the combiner in FFT output order, that is in
ascending ``bitrev_S(n)``, and so do the combiner's results.

8. Combiner
===========

8.1 Planes
----------

Block ``k`` of the data channel is plane ``k`` and block ``k`` of the
pilot channel is plane ``10 + k`` in dual mode. In single-channel modes
block ``k`` is plane ``k``. The channel of a single-channel mode is the
pilot channel in pilot mode, the data channel in data mode, and the one
named by the descriptor's channel bit in exhaustive and full-code-space
modes. A data-channel frame uses the data code set and the product ``D`` of
section 6.2, a pilot-channel frame the pilot code set and the product
``P``. A bin's plane exponents are ``e_p``, and
``E = max e_p`` over the planes the mode uses.

8.2 Alignment
-------------

Each operand is aligned to ``E`` with ``s_p = min(E - e_p, 19)``::

    A_p = R_p                          when s_p = 0
    A_p = (R_p + 2^(s_p - 1)) >>> s_p  otherwise

for each component. All sums below are exact.

8.3 Secondary codes
-------------------

``dc[i]`` (``0 <= i < N_d``) and ``pc[i]`` (``0 <= i < N_p``) are the data
and pilot secondary chips as +1 or -1, from the data and pilot code sets.

8.4 Pilot correlation
---------------------

For pilot alignment ``q`` (``0 <= q < N_p``) and pilot operands ``P_k``::

    Y(q) = sum over k < K of pc[(q + k) mod N_p] P_k

The combiner forms ``Y(q)`` by the subtract-one rewrite. With ``R_sum`` the
sum of the ``K`` operands and ``minus(q)`` and ``plus(q)`` the operand
sums under the window's -1 and +1 chips, it computes ``R_sum - 2 minus(q)``
when the window holds no more -1 than +1 chips, and ``R_sum - 2 plus(q)``,
which equals ``-Y(q)``, otherwise. The minority count of the window is
``min(count(-1), count(+1))``. Because the statistic is a squared magnitude
and the reported combination is corrected for the sign, the result equals
the direct sum.

8.5 Dual mode
-------------

Dual mode needs ``1 <= K <= min(N_d, 10)`` and ``N_p = H N_d`` with an
integer ``H``. Data operands ``D_k`` are planes 0 to ``K - 1`` and pilot
operands ``P_k`` planes 10 to ``9 + K``. For pilot alignment ``q``, with
``d = q mod N_d``::

    D1(q) = sum over k < K with d + k <  N_d of dc[d + k] D_k
    D2(q) = sum over k < K with d + k >= N_d of dc[d + k - N_d] D_k

Alignment ``q`` crosses a symbol boundary when ``d + K - 1 >= N_d``. Its
hypotheses, in index order, are the sign pairs ``(a, b)`` = ``(+1, +1)``,
``(-1, -1)`` and, only when it crosses, ``(+1, -1)`` and ``(-1, +1)``. In
the hypothesis index ``q`` is the outer count and the sign pair the inner
one, so a
phase has ``2 N_p + 2 H (K - 1) = 2 H (N_d + K - 1)`` hypotheses, 76 for L5
at ``K = 10``. Each hypothesis has::

    S = Y(q) + a D1(q) + b D2(q)

8.6 Pilot mode
--------------

Pilot mode needs ``1 <= K <= 20`` and uses the pilot channel only, with
``P_k`` in plane ``k``. Its hypotheses are ``S = Y(q)`` for ``q = 0`` to
``N_p - 1``, in that order.

8.7 Statistic
-------------

The statistic of a hypothesis is ``F(|S|^2, 2E)`` with ``|S|^2 = S_re^2 +
S_im^2`` and the float conversion ``F`` below. The combiner reports the
largest statistic word of each phase with its combination word. Words are
compared after the conversion, so hypotheses whose words are equal tie,
and ties keep the lowest hypothesis index.

8.8 Combination word
--------------------

The combination word of a phase result identifies the winning hypothesis
as listed below. Bits that the table does not name are zero.

.. table:: Combination word

   =========== ======== ====================================================
   Mode        Bits     Content
   =========== ======== ====================================================
   Dual        15:0     Pilot alignment ``q``
   Dual        16       1 when ``a = -1``
   Dual        17       1 when ``b = -1``, equal to bit 16 when ``q`` does
                        not cross
   Pilot       15:0     Pilot alignment ``q``
   Data        15:0     Data alignment ``d``
   Data        17       1 for the hypothesis ``D1(d) - D2(d)``
   Exhaustive  8:0      Sign pattern ``h`` of section 8.11
   Full space  31:0     Zero
   =========== ======== ====================================================

8.9 Counts
----------

Each phase of a bin adds its hypothesis count and its access count. An
access is one operand read into an accumulation lane.

.. table:: Counts per phase

   =========== ============================== ===================================
   Mode        Hypotheses                     Accesses
   =========== ============================== ===================================
   Dual        ``2 H (N_d + K - 1)``          ``K + sum over q of minority(q) +
                                              N_d K``
   Pilot       ``N_p``                        ``K + sum over q of minority(q)``
   Data        ``N_d + K - 1``                ``N_d K``
   Exhaustive  ``2^(K-1)``                    ``K``
   =========== ============================== ===================================

The L5 pilot code at ``K = 20`` gives 180 accesses in pilot mode. The
counts of the full-code-space mode are given in section 13.

8.10 Data mode
--------------

Data mode needs ``1 <= K <= min(N_d, 20)`` and uses the data channel only,
with ``D_k`` in plane ``k``. For data alignment ``d`` (``0 <= d < N_d``),
``D1(d)`` and ``D2(d)`` are the sums of section 8.5. Alignment ``d`` crosses
a symbol boundary when ``d + K - 1 >= N_d``. Its hypotheses, in index
order, are ``S = D1(d) + D2(d)`` and, only when it crosses, ``S = D1(d) -
D2(d)``, with ``d`` the outer count. A phase therefore has ``N_d + K - 1``
hypotheses. The overall sign of a navigation bit is not searched, because
the statistic cannot tell it.

8.11 Exhaustive mode
--------------------

Exhaustive mode needs ``1 <= K <= 10`` and uses one channel, with ``R_k``
in plane ``k``. Hypothesis ``h`` (``0 <= h < 2^(K-1)``) fixes the sign of
``R_0`` at +1 and gives ``R_k`` for ``k >= 1`` the sign -1 when bit ``k - 1``
of ``h`` is 1::

    S(h) = R_0 + sum over 1 <= k < K of (1 - 2 h[k-1]) R_k

The combiner evaluates the ``2^(K-1)`` sums with the modified fast
Walsh-Hadamard transform of Algorithm 1 of "Fast M-Sequence Transform and
Secondary Code Constraints for Composite GNSS Signal Acquisition". The sums
are exact, so the order of evaluation does not change any result.

8.10 Equivalent hypotheses
--------------------------

A hypothesis applies one chip of +1 or -1 to each operand that it reads.
In pilot mode these are ``pc[(q + k) mod N_p]`` on ``P_k``, and dual mode
adds ``a dc[d + k]`` or ``b dc[d + k - N_d]`` on ``D_k``. The chips over
the ``K`` blocks form the hypothesis's chip pattern. Two hypotheses of one
mode are equivalent when their chip patterns are equal or are negatives of
each other. Their sums are then ``S`` and ``S``, or ``S`` and ``-S``, for
any operands, so their statistics are equal at every phase and no signal or
noise can separate them. The same rule holds for every mode whose statistic
is ``|S|^2`` of a signed sum of operands.

Equivalent hypotheses occur when a ``K``-chip window of a secondary code
repeats elsewhere in the code, directly or inverted. In pilot mode at
``K = 1`` every alignment is equivalent to alignment 0. In dual mode
alignments ``q`` and ``q + m N_d`` share ``d``, so when their pilot windows
are inverses of each other, ``(q, a, b)`` is equivalent to
``(q + m N_d, -a, -b)``. Hypotheses whose patterns differ in even one chip
are not equivalent, and noise decides between them.

Because a tie keeps the lowest hypothesis index (section 8.7), the
combination word of a phase never names a hypothesis that has an equivalent
with a lower index. A signal that matches one hypothesis is reported with
the lowest index equivalent to it.

9. Float Format
===============

A statistic, noise mean or threshold is a 32-bit word ``{exponent[7:0],
mantissa[23:0]}`` worth ``mantissa * 2^(exponent - 64)``. Because the
mantissa is normalized, two words compare as unsigned integers.

The conversion ``F(V, e)`` of an integer ``V >= 0`` scaled by ``2^e`` is::

    V = 0:       word 0
    otherwise:   L = bl(V)
                 mantissa = V >> (L - 24)   when L >= 24
                          = V << (24 - L)   when L < 24
                 exponent = e + L - 24 + 64

An exponent above 255 saturates the word to ``0xFFFFFFFF`` and one below 1
gives 0. Neither occurs for the engine's values.

10. Noise Pass and Threshold
============================

The noise pass correlates block 0 of the job's first bin against the noise
code set as a data-channel product. Over all ``N_P`` lags of that inverse
frame::

    sum  = sum over n < N_P of (R_re[n]^2 + R_im[n]^2)
    mean = F(sum, 2 eR - log2 N_P)

The threshold factor ``T`` of the descriptor is unsigned with 4 fractional
bits. With the mean's word as ``{me, mm}``::

    threshold = F(mm * T, me - 64 - 4)

or 0 when the mean or ``T`` is 0. A phase counts as above threshold when
its statistic word is greater than the threshold word.

11. Peak List
=============

11.1 Candidates
---------------

Every phase result of a bin is a candidate ``(s, b, n, c)`` with statistic
word ``s``, bin ``b``, code phase ``n = (w0 + j) mod N_P`` and combination
``c``, offered in the order of section 7. Bins are offered in index order.

11.2 Insertion
--------------

The list holds at most 8 entries, strongest first. Two entries are
neighbors when their bins differ by at most 1 and their circular phase
distance ``min(|n1 - n2|, N_P - |n1 - n2|)`` is at most 2. A candidate is
dropped when a neighbor in the list has a statistic at least as large.
Otherwise every neighbor in the list is removed, the candidate is placed
after every entry whose statistic is at least its own, and the ninth entry,
if any, falls off.

11.3 Staging
------------

A bin's candidates go into a working copy of the job's list and its
above-threshold count into a working count. A committed bin makes both the
job's own, and a discarded bin restores them. Hypothesis and access counts
of a bin are added to the job only when it commits.

12. Retry
=========

A bin whose frames saturated is discarded and run once more with the safe
schedule on its signal and inverse frames. Bins commit in index order, so
a discarded bin runs again before any later bin of its job commits. A bin
run with the safe schedule always commits. The noise pass is retried in the
same way. The record counts every discard.

13. Full Code Space
===================

13.1 Jobs
---------

The full-code-space mode searches every code phase (``W = N_P`` and ``w0 =
0``, whatever the descriptor holds) and sums ``B`` blocks non-coherently,
with ``1 <= B <= 20``. With ``K = 1`` it uses one channel, or both channels
when the descriptor's both bit is set. With ``K = 2`` it uses one channel,
and ``B`` must be even. A frame is one inverse frame of one block and
channel, in the order of section 2.2 of the unit specification, with ``R``
its lags below ``N_P`` and ``e`` its exponent.

13.2 Terms
----------

Every lag ``n < N_P`` gets one term per frame with ``K = 1`` and one per
block pair with ``K = 2``:

.. table:: Full-code-space terms

   ======== ===================================================== ============ ======
   ``K``    Term ``v``                                            Exponent     ``G``
   ======== ===================================================== ============ ======
   1        ``R_re^2 + R_im^2``                                   ``t = 2e``   5
   2        ``max(|A_0 + A_1|^2, |A_0 - A_1|^2)`` for blocks      ``t = 2E``   7
            ``2m`` and ``2m + 1``
   ======== ===================================================== ============ ======

``A_0`` and ``A_1`` are the two blocks' lags aligned to ``E = max(e_0, e_1)``
by section 8.2, and the term is added when the pair's second block is
written.

13.3 Running sum
----------------

Each lag keeps an unsigned 36-bit mantissa ``M[n]``, and the bin keeps one
running exponent ``X``, so a sum is worth ``M[n] 2^X``. Before the bin's
first term ``M[n] = 0``. For every frame that adds terms, with the terms'
exponent ``t``::

    X' = t + G                                   first term of the bin
    X' = max(X, t + G)                           otherwise
    d  = X' - X
    c  = X' - t
    M[n] = ((M[n] + 2^(d-1)) >>> d) when d > 0, else M[n]
    M[n] = M[n] + ((v + 2^(c-1)) >>> c)
    X  = X'

A shift ``d`` of 36 or more makes ``M[n]`` zero. ``c >= G`` keeps every
added value below ``2^30 + 2``, so 40 terms never overflow 36 bits.

13.4 Results
------------

After the bin's last frame the statistic of lag ``n`` is ``F(M[n], X)``
(section 9), with combination word 0. Results leave in the order of section
7 with ``W = N_P``, so phase ``n`` has window index ``n``. Each phase adds
``B`` hypotheses with ``K = 1``, on one channel or both, and ``B / 2`` with
``K = 2``, and one access per operand read: ``B``, or ``2B`` with both
channels.

