Loudi-EMB arithmetic
====================

Every result that Loudi-EMB writes to memory or sends on a stream is fixed to
the bit by the rules below. The reference model implements them as written,
and the RTL reaches the same bits with pipelined 16 x 16 multiplies, three-stage
binary32 adders and constant tables. Where a rule names an order of
operations, the order is part of the result.

Descriptors, failures and the packet layout are in the Loudi-EMB interface
specification.

Notation
--------

Integers are two's complement unless called unsigned. The operators below are
exact on mathematical integers, and the width of a result is given where it
matters for the hardware.

============== ==============================================================
Notation       Meaning
============== ==============================================================
``a >> s``     arithmetic shift right, that is ``floor(a / 2^s)``
``a mod 2^s``  the non-negative remainder, ``a - (a >> s) * 2^s``
``sat16(a)``   ``a`` clamped to -32,768 .. 32,767
``sat32(a)``   ``a`` clamped to -2^31 .. 2^31 - 1
``usat32(a)``  ``a`` clamped to 0 .. 2^32 - 1
``add(a, b)``  binary32 sum, rounded to nearest even
``sub(a, b)``  binary32 difference, rounded to nearest even
``mul(a, b)``  binary32 product, rounded to nearest even
``f32(h)``     the bfloat16 bit pattern ``h`` widened to binary32 (``h << 16``)
``bf16(x)``    binary32 ``x`` rounded to bfloat16, see below
============== ==============================================================

The reciprocal table R of the Loudi-EMB interface specification (section
GATHER, LQ pooling) is extended to the row dimension by the same formula:
``RD[m] = floor((2^17 + m) / (2 m))`` for m = 1 to 128, so ``RD[m] = R[m]``
for m up to 32. RD fits 17 bits, and only ``RD[1] = 65536`` needs the
seventeenth.

Binary32 rules (LB)
-------------------

``add``, ``sub`` and ``mul`` follow IEEE 754 binary32 with round to nearest
even. Subnormal inputs and results are kept, never flushed to zero. Overflow
gives an infinity of the right sign, and infinities follow IEEE 754 (for
example ``add(+inf, -inf)`` is NaN). Exact zeros follow IEEE 754 as well:
``add(+0, -0)`` and ``sub(x, x)`` for a finite x give +0.

Every NaN produced by an operation is the canonical quiet NaN ``0x7FC00000``,
whatever the payload or sign of a NaN input. No exception flags exist. A value
that is only moved (a gradient written into a free slot, a bfloat16 widened by
``f32``) keeps its bits.

The binary32 reciprocal table is ``RB[m] = 1/m`` rounded to nearest even, for
m = 1 to 128 (NumPy's ``float32(1.0 / m)`` gives the same bits). Examples:
``RB[3] = 0x3EAAAAAB``, ``RB[7] = 0x3E124925``, ``RB[100] = 0x3C23D70A``.

Rounding to bfloat16
~~~~~~~~~~~~~~~~~~~~

``bf16(x)`` rounds to nearest even on the bit pattern. For a NaN ``x`` (exponent
all ones, fraction non-zero) the result is ``0x7FC0``. Otherwise, with ``x``
as an unsigned 32-bit pattern::

   bf16(x) = (x + 0x7FFF + ((x >> 16) & 1)) >> 16

This keeps subnormals, sends a finite value at or above the rounding midpoint
of the largest bfloat16 to infinity, and keeps infinities and signed zeros.

Weights
~~~~~~~

A weight ``w`` is int16 with 14 fraction bits in both builds. LB uses the
binary32 value ``wf = w * 2^-14``, which is exact.

LB pooling
----------

The LQ rules are in the Loudi-EMB interface specification (section GATHER,
LQ pooling). In LB, with ``x[i][e]`` the bfloat16 elements of the bag's rows in lookup order
and n the bag's lookup count, every element is computed on its own:

- Sum: ``acc = +0``, then ``acc = add(acc, f32(x[i][e]))`` for i = 0 to n - 1.
  The result is ``acc``.
- Mean: as sum, then ``out = mul(acc, RB[n])``.
- Weighted sum: ``acc = +0``, then
  ``acc = add(acc, mul(f32(x[i][e]), wf[i]))`` for i = 0 to n - 1.

An empty bag gives +0 in every element. Note that the mean multiplies by a
rounded reciprocal, so it can differ from a division in the last place.

Gradient expansion (BACKWARD)
-----------------------------

Lookup i of a bag with n lookups adds the contribution ``c[e]`` of the bag's
pooled gradient ``g[e]`` to element e of its slot.

===== ========================================== ============================
Pool  LQ contribution (g int32)                  LB contribution (g binary32)
===== ========================================== ============================
sum   ``c = g``                                  ``c = g``
mean  ``c = (g * RD[n] + 2^15) >> 16``           ``c = mul(g, RB[n])``
wsum  ``c = sat32((g * w[i] + 2^13) >> 14)``     ``c = mul(g, wf[i])``
===== ========================================== ============================

The LQ mean cannot overflow, because ``RD[n] <= 2^16``, and n = 1 returns g
unchanged. The weighted product is 47 bits before the shift. The contribution
keeps the fraction bits of the pooled gradient, which the engine never needs
to know.

Slot accumulation
~~~~~~~~~~~~~~~~~

The first contribution to a slot after the slot is allocated is written
unchanged. Every later one is added: ``slot = sat32(slot + c)`` in LQ and
``slot = add(slot, c)`` in LB. Contributions reach a slot in lookup order
(bags in order, positions in order within a bag), and the order matters
because of saturation and rounding.

LQ optimizer
------------

The optimizer reads the row ``w[e]`` (int16, F fraction bits), the slot
``g[e]`` (int32) and, for Adagrad, the state word ``s`` of the row. Its
parameters come from the table descriptor.

================ ======= ====================================================
Word             Bits    LQ field
================ ======= ====================================================
LR (6)           [15:0]  L, unsigned learning rate
LR (6)           [31:16] zero
EPS (7)          [31:0]  epsilon, unsigned, in the format of the state word
OPTCFG (8)       [5:0]   S, right shift of the update product, 0 to 63
OPTCFG (8)       [12:8]  Q, right shift of the gradient before squaring, 0 to 31
OPTCFG (8)       others  zero
================ ======= ====================================================

Row-wise Adagrad state
~~~~~~~~~~~~~~~~~~~~~~

The state word of row r is an unsigned 32-bit integer at ``STATE + 4 r``. For
each row the optimizer computes, before any element of the row is updated::

   h[e]   = sat16(g[e] >> Q)
   sumsq  = h[0]^2 + h[1]^2 + ... + h[dim-1]^2        (38 bits, exact)
   mean   = (sumsq * RD[dim] + 2^15) >> 16
   s'     = usat32(s + mean)
   v      = max(usat32(s' + EPS), 1)

and writes ``s'`` back as the row's new state word.

Inverse square root
~~~~~~~~~~~~~~~~~~~

The inverse square root of v is a table seed and one Newton step, all on
16-bit operands:

1. Normalize. With z the count of leading zeros of the 32-bit v, let
   ``k = z - (z mod 2)``, ``vn = v << k`` (32 bits, so ``vn[31:30]`` is not
   zero) and ``p = 15 - k / 2``, between 0 and 15. Then
   ``v = (vn / 2^30) * 4^p``.
2. Seed. ``mq = vn[31:16]`` and ``i = mq[15:10]``, between 16 and 63. The seed
   is ``y0 = Y[i]`` from a 48-entry table of 16-bit unsigned values,
   ``Y[i] = isqrt(floor(2^37 / (2 i + 1)))``, the reciprocal square root at
   the middle of the entry's interval, truncated. For checking:
   ``Y[16] = 64535``, ``Y[32] = 45983``, ``Y[63] = 32896``.
3. Newton step, with the widths shown::

      a16 = (y0 * y0) >> 16            16 bits
      b   = mq * a16                   32 bits
      c   = 3 * 2^30 - b               32 bits, always positive
      c16 = c >> 16                    16 bits
      y1  = (y0 * c16) >> 15           16 bits, at most 65,511

Then ``1 / sqrt(v)`` is approximately ``y1 * 2^-16 * 2^-p``. Over all mq the
relative error is below 2^-11. Each of the four products is one 16 x 16
multiply.

Update and stochastic rounding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both optimizers use one per-element step. The multiplier M and the total shift
T are fixed per row:

========= ============================== =========
Optimizer M (16 bits, unsigned)          T
========= ============================== =========
SGD       ``L``                          ``S``
Adagrad   ``(L * y1) >> 16``             ``S + p``
========= ============================== =========

For element e, with ``r16`` the 16 random bits of its LFSR step::

   d    = g[e] * M                                  48 bits, signed
   q    = d >> T
   f16  = floor((d mod 2^T) * 2^16 / 2^T)          top 16 bits of the discarded fraction
   w'   = sat16(w[e] - (q + (f16 > r16 ? 1 : 0)))

For T below 16 the discarded fraction is padded with zeros on the right, and
for T = 0 ``f16`` is zero and nothing is rounded. The comparison rounds up with
probability ``f16 / 2^16``, so the rounding is unbiased to 16 bits.

The shifts carry the fraction bits. With the slot gradient in Fg fraction bits
and L in FL fraction bits, SGD needs ``S = FL + Fg - F``. For Adagrad the state
and EPS have ``2 (Fg - Q)`` fraction bits and ``S = FL + Q - F``. Software
should keep L at 2^15 or above, because Adagrad keeps only the top 16 bits of
``L * y1``.

LFSR
~~~~

The random bits come from a 32-bit Fibonacci LFSR with the polynomial
x^32 + x^22 + x^2 + x + 1. One shift is::

   s = {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]}

One step is 16 shifts, and ``r16`` is ``s[15:0]`` after the step, that is, the
16 new bits. The register is loaded from SEED (descriptor word 8) when a
BACKWARD or UPDATE starts, and a zero SEED loads 1, because the all-zero state
never leaves zero. It steps once for every element of every row whose
write-back the job issues, one that then fails included, in element order
within a row and in write-back order between rows. From a seed of 1 the first two steps give ``r16 = 0xB6DB`` and
``0x68A3``. With two lanes the hardware takes two steps per cycle.

LB optimizer
------------

In LB the row elements are bfloat16, and the slot, LR, EPS and the state word
are binary32. OPTCFG and the fraction bits F are not used.

- SGD: ``w' = bf16(sub(f32(w[e]), mul(LR, g[e])))``.
- Adagrad: the squares ``sq[e] = mul(g[e], g[e])`` are summed in twelve partial
  sums. Partial j (j = 0 to 11) starts at +0 and adds the squares of elements
  ``e = j, j + 12, j + 24, ...`` in ascending order. The partials are then
  reduced as ``sumsq = ((P0 + P1) + (P2 + P3)) + ((P4 + P5) + (P6 + P7)) +
  ((P8 + P9) + (P10 + P11))``, where every ``+`` is ``add``, the first two
  groups are added first and the third group last. Then::

     mean = mul(sumsq, RB[dim])
     s'   = add(s, mean)
     v    = add(s', EPS)
     a    = mul(LR, rsqrt(v))
     w'   = bf16(sub(f32(w[e]), mul(g[e], a)))

  The twelve partials match four lanes that each keep three interleaved sums
  for a three-stage adder.

``rsqrt(v)`` reuses the LQ table and Newton step. A NaN or negative v gives
the canonical NaN, a zero gives +inf and +inf gives +0. Otherwise v (normal
or subnormal) is written as ``m * 2^E`` with m in [1, 2). When E is odd, m is
doubled and E lowered by one, so that m lies in [1, 4) and E is even. With
``mq = floor(m * 2^14)`` (16 bits) and ``i = mq[15:10]``, the seed and
Newton step above give y1, and
``rsqrt(v) = y1 * 2^-16 * 2^(-E/2)``, which binary32 holds exactly.

Delta and key (SELECT_PACK)
---------------------------

For region element i, with ``cur`` and ``snap`` the row elements of the table
and of the snapshot and ``res`` the residual-in word:

===== ================================================ ==========================================
Build acc                                              key
===== ================================================ ==========================================
LQ    ``sat32((cur - snap) + res)``                    ``min(|acc|, 2^31 - 1)``
LB    ``add(sub(f32(cur), f32(snap)), res)``           acc bits with bit 31 cleared, zero for NaN
===== ================================================ ==========================================

In LQ ``cur - snap`` is exact in 17 bits and acc keeps the table's F fraction
bits. Keys are compared as unsigned 32-bit integers. For binary32 the order
of these keys is the order of magnitudes, with +inf above every finite value.
A zero key is never selected. A NaN acc is counted and, by its zero key, never
selected.

Quantization (SELECT_PACK)
--------------------------

Each packet sends its entries either as INT8 values with one power-of-two
scale ``2^x`` or as raw 16-bit values. Here ``kmax`` is the largest key among
the packet's entries.

INT8 scale
~~~~~~~~~~

``x0`` is the smallest integer with ``kmax <= 127 * 2^x0``. The exponent sent
is ``x = min(max(x0, lo), 15)`` with ``lo = 0`` in LQ and ``lo = -24`` in LB.
The upper limit is the largest FP16 power of two, and the lower limit in LB
is the smallest FP16 subnormal. In LQ the scale counts units of the
accumulator's least significant bit, so the value it stands for is
``2^(x - F)``.

- LQ: with t the bit length of kmax (1 to 31), ``x0`` is ``t - 7``, plus one
  when ``kmax > 127 * 2^(t - 7)``.
- LB: with kmax the binary32 ``1.f * 2^E``, ``x0`` is ``E - 6`` when the
  fraction field is at most ``0x7E0000`` and ``E - 5`` otherwise. A
  subnormal kmax gives ``x = -24`` and +inf gives ``x = 15``.

The scale field holds the FP16 bits of ``2^x``: ``(x + 15) << 10`` for x from
-14 to 15 and ``1 << (x + 24)`` for x from -24 to -15.

INT8 values and residuals
~~~~~~~~~~~~~~~~~~~~~~~~~

Each entry's value is ``val = acc / 2^x`` rounded to the nearest integer with
halves to even, then clamped to -127 .. 127. The hardware forms it by shifting
acc, and the clamp only acts when x was limited to 15. The residual written
back for the entry is:

- LQ: ``acc - val * 2^x``, exact in int32.
- LB: ``sub(acc, val * 2^x)``, where ``val * 2^x`` is exact in binary32.

Raw values and residuals
~~~~~~~~~~~~~~~~~~~~~~~~

- LQ: ``val = sat16(acc)``, sent as int16, and the residual is ``acc - val``.
- LB: ``val = bf16(acc)``, sent as bfloat16, and the residual is
  ``sub(acc, f32(val))``.

Error feedback invariant
~~~~~~~~~~~~~~~~~~~~~~~~

In LQ, for every element of the region, the residual-in word plus
``cur - snap`` equals the dequantized sent value (``val * 2^x`` or ``val``, zero
for an element not sent) plus the residual-out word, exactly. The one
exception is an element whose acc saturated, which needs a residual-in within
2^16 of the int32 limits. In LB the same relation holds up to the rounding of
``add`` and ``sub``. A job with CLIP or NOISE keeps the form given in section
Quantization and the corrected residual.

Clipping and noise (SELECT_PACK)
--------------------------------

The CLIP and NOISE options of SELECT_PACK (Loudi-EMB interface specification,
section Clipping and noise) replace acc by two values. The delta pass writes
a_i to residual-out, and y_i is keyed, selected and quantized. With CLIP clear
a_i is acc_i, and with NOISE clear y_i is a_i. CLIP works on whole rows. The
elements of one row are ``acc[e]`` for e = 0 to dim - 1, and C is descriptor
word 9.

Scale factor
~~~~~~~~~~~~

Both builds use the optimizer's inverse square root (section Inverse square
root) on a 16-bit mq with ``mq[15:14]`` not zero. ``Newton(mq)`` below is the
y1 that steps 2 and 3 there give, the seed ``Y[mq[15:10]]`` followed by one
Newton step.

The factor is formed from a positive integer ``P``, the product of C's
significand and y1, by keeping its 16 leading bits and biasing them down:

- t is the bit length of P,
- ``Mraw = P >> (t - 16)``, or ``P << (16 - t)`` when t is below 16, so
  Mraw lies between 2^15 and 2^16 - 1,
- ``M = Mraw - (Mraw >> 10)``.

M is between ``(1 - 2^-10) * Mraw`` and ``(1 - 2^-10 + 2^-15) * Mraw``. The
bias is needed because the table and Newton step are not exact. Over every
mq, ``Newton(mq) * sqrt(mq) / 2^23`` lies between 0.99961 and 1.00003, and
the upper bound holds with ``sqrt(mq + 1)`` as well, which covers the bits
of S that mq drops. The method's relative error stays below 2^-11,
which the bias of at least ``2^-10 - 2^-15`` exceeds, so
``(1 + 2^-11) * (1 + 2^-15) * (1 - 2^-10 + 2^-15)`` is below 1 and the
factor never reaches C divided by the norm. With S the sum of squares that
the factor is computed from, every clipped row has

   0.99861 C <= f_r * sqrt(S) <= 0.99910 C.

The lower bound comes from the smallest ratio above, the largest bias and
the truncation of P to Mraw, and is checked by evaluating every mq.

LQ clipping
~~~~~~~~~~~

The sum of squares of a row is exact::

   S = acc[0]^2 + acc[1]^2 + ... + acc[dim-1]^2       70 bits, unsigned

Its order does not matter. When ``S <= C^2`` (exact, C^2 has 64 bits) the row
is not clipped and ``a[e] = acc[e]``. Otherwise:

1. Normalize. With L the bit length of S (2 to 70), ``q = floor((L - 15) / 2)``
   (-7 to 27) and ``mq = S >> 2q``, a left shift by ``-2q`` when q is
   negative. So mq has 16 bits and ``mq[15:14]`` is not zero. For S below
   2^32 this is the normalization of section Inverse square root.
2. ``y1 = Newton(mq)``, so that ``1 / sqrt(S)`` is approximately
   ``y1 * 2^(-23 - q)``.
3. ``P = C * y1`` (48 bits), M and t as in section Scale factor, and
   ``sh = 39 + q - t``, which lies between 15 and 51. The factor is
   ``f_r = M * 2^-sh``.
4. Every element is scaled toward zero::

      a[e] = sign(acc[e]) * ((|acc[e]| * M) >> sh)

   The product has at most 48 bits, and a shift of 48 or more gives zero.

LB clipping
~~~~~~~~~~~

The sum of squares is kept in a wide format W: zero, or ``m * 2^E`` with a
24-bit significand m in [1, 2) and an exponent E wider than binary32's. A
non-zero sum of squares of finite binary32 values lies between 2^-298 and
2^264, so a 10-bit two's complement E holds it. Every W result is rounded
upward: ``up(x)`` is the smallest W value at or above the exact non-negative
x. Rounding upward makes the computed S an upper bound of the exact sum.

A NaN element is left out of the sum and keeps its acc (the canonical NaN).
In a row with no infinite element:

- Each square ``sq[e] = up(acc[e]^2)`` is formed from the exact 48-bit
  product of significands. A zero of either sign gives 0.
- Six partial sums start at 0. Partial j (j = 0 to 5) adds the squares of the
  elements ``e = j, j + 6, j + 12, ...`` in ascending order as
  ``Pj = up(Pj + sq[e])``.
- ``S = up(up(up(P0 + P1) + up(P2 + P3)) + up(P4 + P5))``, the first two
  pairs added first.

The six partials match two lanes, one per element of a delta-pass beat, each
keeping three interleaved sums for a three-stage adder, so a row of any dim
from 8 to 128 is summed at two elements per cycle.

When ``S <= C^2``, compared exactly, the row is not clipped and ``a[e] =
acc[e]`` with its bits kept. Otherwise:

1. Normalize. S is ``m * 2^E`` with m in [1, 2). When E is odd, m is doubled
   and E lowered by one. ``mq = floor(m * 2^14)``.
2. ``y1 = Newton(mq)``, so that ``1 / sqrt(S)`` is approximately
   ``y1 * 2^-16 * 2^(-E/2)``.
3. C is ``c * 2^Ec`` with the integer c in [2^23, 2^24), a subnormal C
   normalized first. ``P = c * y1`` (38 to 40 bits), M and t as in section
   Scale factor, and ``f_r = M * 2^(t - 32 + Ec - E/2)``.
4. ``a[e] = rz(acc[e] * f_r)``, where ``rz`` rounds the exact product once
   toward zero to binary32, subnormal results included. The result keeps
   acc's sign, so a zero acc or a product below 2^-149 gives a zero of that
   sign.

A row that holds an infinity is always clipped, as the limit of clipping the
row while its infinite elements grow. Each element is replaced by ``x[e]``:
+1 or -1 for an infinity of that sign, a zero of acc's sign for a finite
element, and a NaN stays. S is the number of infinite elements, exact in W,
and steps 1 to 3 above give f_r. Then ``a[e] = rz(x[e] * f_r)``, so each
infinity becomes f_r rounded toward zero with its sign and every finite
element a signed zero.

Bounds
~~~~~~

The exact L2 norm of a's row never exceeds C. An unclipped row has an exact
sum of squares of at most C^2 (in LB because S is rounded upward), and a
clipped row has ``|a[e]| <= |acc[e]| * f_r`` and ``f_r * sqrt(S) < C``. A row
with m infinities has norm at most ``sqrt(m) * f_r < C``.

A clipped row falls short of C by at most the factor's bias and the
rounding of its elements:

- LQ: ``norm(a) > 0.99861 C - sqrt(dim)``, because each element loses less
  than one least significant bit.
- LB: S exceeds the exact sum of squares by less than a factor
  ``(1 + 2^-23)^25 < 1 + 2^-18``, since no term passes through more than 25
  roundings at dim 128, and each element loses less than ``2^-23`` of its
  magnitude or, below the normal range, less than 2^-149. So
  ``norm(a) > 0.99860 C - sqrt(dim) * 2^-149`` for a row without an infinity.

Grid and noise
~~~~~~~~~~~~~~

With NOISE set, ``z[i]`` is the element's sample (Loudi-EMB interface
specification, section Noise samples) and 2^G the grid. For a NaN a_i, y_i is
the canonical NaN and its key is zero. Otherwise::

   n[i] = round-half-even(a[i] / 2^G)
   y[i] = (n[i] + z[i]) * 2^G

- LQ: n is a_i shifted right by G with halves to even, exact. The checks keep
  ``|y| <= C + 127.5 * 2^G`` within 23 bits.
- LB: ``a / 2^G`` is rounded exactly, and ``|n| <= 2^23`` because
  ``C / 2^G < 2^23``. y is exact in binary32, because ``|n + z| < 2^24``
  and G is at least -126. y is +0 when ``n + z`` is 0.

The key of y_i is that of section Delta and key with y_i in place of acc.

Quantization and the corrected residual
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The packets quantize y_i as section Quantization quantizes acc. The checks
keep every ``|y_i|`` at most ``127 * 2^15`` for INT8, so the scale exponent is
never limited to 15 and no value is clamped. They keep it at most 32,767 for
LQ raw values, so sat16 does not act, and below the largest finite bfloat16
for LB raw values, so bf16 never overflows. The quantization remainder ``rq``
of a sent element is the residual of that section computed from y_i: ``y -
val * 2^x`` for INT8 and ``y - sat16(y)`` (LQ) or ``sub(y, f32(bf16(y)))``
(LB) for raw values. It is exact in both builds.

With ``g = n * 2^G`` the grid value, the corrected residual written for a
sent element is:

- LQ: ``(a - g) + rq``, exact in int32. It equals
  ``a + z * 2^G - deq(sent)``, so ``a + z * 2^G = deq(sent) + residual-out``.
- LB: ``add(sub(a, g), rq)``. ``sub(a, g)`` is exact, because ``|a - g|`` is
  at most ``2^(G-1)`` and a multiple of a's unit in the last place, or a
  itself when n is zero. So the only rounding is that of the final add, to
  nearest even, and the result is ``a + z * 2^G - deq(sent)`` rounded once.

Without NOISE, g is a and rq is the residual of section Quantization, so
the corrected residual is that residual with a in place of acc. An element
not sent keeps a_i in residual-out in every case.

Examples
~~~~~~~~

LQ, dim 8, C = 100, G = 2, k = 1, INT8. The row holds acc = [300, 400, 0,
...], so S = 250,000 is above C^2 = 10,000. L is 18, q is 1, mq is 62,500
and ``mq[15:10]`` is 61, so y0 = 33,427 and y1 = 33,553. P = 3,355,300
has t = 22, so Mraw = 52,426, M = 52,375 and sh = 18, and f_r is
``52,375 / 2^18 = 0.19979``. The clipped row is a = [59, 79, 0, ...], with
norm 98.6. The truncation of 59.94 and 79.92 costs more than the factor's
bias, as the review case with this row found. n = [15, 20] (14.75 and 19.75
rounded). With samples z = [-4, 1], y = [44, 84], and element 1 is sent
alone with scale 2^0 and value 84. Its corrected residual is
``(79 - 80) + 0 = -1``, which is ``79 + 1 * 4 - 84``, and element 0 keeps 59.

LB, dim 8, C = 1.0 (0x3F800000), G = -8, k = 1, raw values. The row holds
acc = [3.0, 4.0, 0, ...]. P0 = 9 and P1 = 16, so S = 25, which is
``1.5625 * 2^4``, and mq = 25,600, y1 = 52,420. C is ``2^23 * 2^-23``, so
P = 439,730,831,360 with t = 39, Mraw = 52,420, M = 52,369 and
``f_r = 52,369 * 2^-18 = 0.199772``. The clipped row is a = [0x3F196CC0,
0x3F4C9100, 0, ...] (0.599316 and 0.799088), with norm 0.99886. n = [153,
205]. With samples z = [2, -3], y = [0x3F1B0000, 0x3F4A0000] (155/256 and
202/256), and element 1 is sent as the bfloat16 0x3F4A with rq = 0. Its
corrected residual is ``sub(a, 205/256)``, 0xBADE0000 (-0.00169373), and
element 0 keeps 0x3F196CC0.

Downlink merge (MERGE)
----------------------

MERGE adds the dequantized value g of an entry to the snapshot element
``snap`` that it names. An element that no entry names is copied bit for
bit, in both builds, so a -0 or a NaN in the snapshot stays as it is. The
value of an entry is an int8 ``v`` when the packet's FORMAT bit 0 is zero and
a raw 16-bit value otherwise. For INT8 the packet's SCALE holds the FP16 bits
of a finite scale s of either sign: with sign bit sg, exponent field ex and
fraction field fr, ``s = (-1)^sg * M * 2^E`` where ``M = 1024 + fr`` and
``E = ex - 25`` for ex from 1 to 30, and ``M = fr`` and ``E = -24`` for a
zero ex. Any finite scale is accepted, not only the powers of two that the
engine itself sends.

LQ merge
~~~~~~~~

SCALE counts table LSBs, as in the uplink, so the fraction bits F of the
table do not enter.

- INT8: ``g = rhe(v * (-1)^sg * M * 2^E)``, where ``rhe`` rounds to the
  nearest integer with halves to even. ``v * M`` is exact in 19 bits, a
  non-negative E shifts it left and a negative E shifts it right with that
  rounding. g is kept exact, ``|g| < 2^23``, and is not saturated.
- Raw: g is the int16 value.
- The new element is ``sat16(snap + g)``.

For example, F = 8, SCALE 2.0 (0x4000) and v = 3 give g = 6, and a snapshot
element of -30,000 with v = 100 and SCALE 512.0 (0x6000) gives
``sat16(-30,000 + 51,200) = 21,200``.

LB merge
~~~~~~~~

- INT8: ``g = v * s`` in binary32, which is exact because ``v * M`` has at
  most 19 significant bits and every such product lies in the normal range
  of binary32. When v or s is zero, g is a zero whose sign bit is the
  exclusive or of the signs of v and s.
- Raw: ``g = f32(h)`` for the bfloat16 value h, with its bits kept (a NaN
  value included).
- The new element is ``bf16(add(f32(snap), g))``, with the binary32 rules and
  the bfloat16 rounding above. A NaN snapshot or g therefore gives 0x7FC0, an
  infinity follows IEEE 754 (``+inf`` plus ``-inf`` gives 0x7FC0), and a sum
  at or above the rounding midpoint of the largest bfloat16 becomes an
  infinity.

For example, a named snapshot element of -0 (0x8000) with g = +0 gives +0
(0x0000), while the same element unnamed stays 0x8000.
