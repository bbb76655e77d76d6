Numerics
========

This section defines every arithmetic step of an attention job bit for bit.
The C++ reference model implements exactly these steps, and the RTL must
produce the same bits. The scheme is the Q4K8P8V4 group quantization of the
paper "DiFlash: A 13.70TOPS/W 156.05Pixels/mJ Video Generation Accelerator
with Bubble-Free Online-Quantized FlashAttention and Query-Reuse Sliding-Tile
Attention" (sections III and IV), with our own choices of rounding, order and
tables.

Floating-point operations
-------------------------

All arithmetic on real values is FP32 (IEEE 754 binary32) or BF16 (the upper
16 bits of binary32). We use four FP32 primitives, and every step below is
written in terms of them.

``mul(a, b)``, ``add(a, b)``, ``sub(a, b) = add(a, -b)``
  Round to nearest, ties to even. Subnormal inputs are read as zero of the
  same sign. When the exact result has a magnitude below 2^-126 (before
  rounding), the result is a zero with the sign of the exact result. An exact
  zero sum is +0, unless both addends are -0. Overflow gives an infinity of
  the right sign. Every NaN result is the canonical ``0x7FC00000``, and the
  invalid cases are the IEEE ones (``0 * inf``, ``inf - inf``).

``i2f(n)``
  Signed integer to FP32. Every integer sum in this design is below 2^24 in
  magnitude, so the conversion is exact.

``bf16(x)``
  FP32 to BF16, round to nearest, ties to even, on the low 16 bits. A NaN
  gives ``0x7FC0``. A carry into the exponent may give an infinity.

``rint(x)``
  FP32 to integer, round to nearest, ties to even. A NaN gives 0.

A BF16 value widens to FP32 by appending 16 zero bits. A BF16 subnormal
is read as zero.

Comparisons (``max``, ``<``) on FP32 values order them as sign-magnitude
integers, so -0 is below +0 and the result is deterministic.

Reciprocal
----------

``recip(x)`` takes a positive FP32 value and never divides. Let ``e`` be the
biased exponent of ``x`` and ``m`` the top 7 bits of its fraction. The seed
``y0`` comes from a 128-entry table:

* for ``m = 0``, ``y0`` has exponent ``254 - e`` and fraction 0;
* otherwise ``y0`` has exponent ``253 - e`` and fraction
  ``T[m] = round(2^31 / (128 + m)) - 2^23`` (no ties occur).

A seed exponent below 1 makes the result +0. ``x = 0`` gives +inf,
``x = inf`` gives +0 and a NaN gives the canonical NaN. Two Newton steps
follow:

.. code-block:: text

   y1 = mul(y0, sub(2.0, mul(x, y0)))
   y  = mul(y1, sub(2.0, mul(x, y1)))

The table is generated with the exponent table by ``scripts/gen_tables.py``.

Group quantization
------------------

A group of BF16 values ``x[i]`` is quantized to signed or unsigned integers
with one BF16 scale. The format maximum ``QMAX`` and its FP32 reciprocal
constant ``CINV`` are:

====== ================= ======== ================
tensor format            QMAX     CINV
====== ================= ======== ================
Q      INT4 signed       7        ``0x3E124925``
K      INT8 signed       127      ``0x3C010204``
V      INT4 signed       7        ``0x3E124925``
P      8-bit unsigned    255      ``0x3B808081``
====== ================= ======== ================

The steps are:

1. ``a = max |x[i]|`` over the group (exact; masked and non-finite elements
   count as zero).
2. ``s = bf16(mul(a, CINV))``.
3. If ``s`` is zero, every element quantizes to 0 and the stored scale is 0.
4. Otherwise ``inv = recip(s)`` and ``q[i] = clamp(rint(mul(x[i], inv)),
   -QMAX, QMAX)`` (``0..255`` for P). A masked or non-finite element codes
   to 0.

An all-zero group has scale 0. An all-equal group of value ``v`` has
``s = bf16(|v| / 7)`` rounded as above and every element at the same
code, normally 7.

Groups
~~~~~~

The quantization group size ``g`` (32, 64 or 128) is a job field.

* Q and K are grouped along the lanes of one row. The group width is
  ``gw = min(g, d)`` lanes, so a 128-lane row has ``128 / gw`` groups, and
  group ``G`` holds lanes ``G * gw .. G * gw + gw - 1``. At d = 64 no group
  spans the two heads.
* V and P are grouped along keys. The group width is ``kw = min(g, 64)``
  keys, so a 64-key tile has one or two key groups. V has one scale per lane
  and key group, P one per query row, head half and key group.

Masks and non-finite inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows past the tensor end, and the lanes of an inactive head half, are zeros
for quantization. A BF16 input with exponent 255 (infinity or NaN) is also
treated as zero, and sets the job's non-finite flag. So every scale and every
downstream value of a job is finite unless an FP32 result overflows.

Scores
------

For query row ``r`` and key ``k`` of a tile, with groups ``G`` along the
lanes:

.. code-block:: text

   n[G]  = sum over lanes l in G of q[r][l] * k[k][l]        (exact integer)
   d[G]  = mul(i2f(n[G]), mul(sq[r][G], sk[k][G]))

The group terms combine in a fixed order:

============ =========================== ==================================
d            groups per 128 lanes         score
============ =========================== ==================================
128          1 (g = 128)                 ``d[0]``
128          2 (g = 64)                  ``add(d[0], d[1])``
128          4 (g = 32)                  ``add(add(d[0], d[1]), add(d[2], d[3]))``
64, per head 1 (g >= 64)                 head h: ``d[h]``
64, per head 2 (g = 32)                  head h: ``add(d[2h], d[2h+1])``
============ =========================== ==================================

Exponential
-----------

The softmax scale ``c`` comes from the descriptor (a zero field selects
``1/sqrt(d)``: ``0x3DB504F3`` at d = 128, ``0x3E000000`` at d = 64). The job
constant is

.. code-block:: text

   alpha = mul(mul(c, 0x3FB8AA3B), 2^23)        (log2(e) = 0x3FB8AA3B)

and ``beta = 127 * 2^23 = 0x4E7E0000``. For an argument ``t <= 0`` the
function ``E(t)`` is as follows. A NaN argument gives the canonical NaN, which
can only happen when scores overflow FP32 (a NaN score sorts above +inf, so it
becomes the row maximum).

1. Zero detector: if the build has skipping and ``|t| < thr``, the result is
   1.0. ``thr`` is the zero-threshold register (reset value ``0x3B000000``,
   2^-9). A threshold of 0 never fires. The build without skipping has no
   detector.
2. ``y = add(mul(t, alpha), beta)``.
3. A NaN ``y``, which only ``t = 0`` with ``alpha = +inf`` gives, yields the
   canonical NaN. A valid scale above about 2^104.5 makes ``alpha`` +inf.
   If ``y < 2^23`` (including -inf) the result is +0. This is the FP32
   underflow point.
4. Otherwise ``n = (uint32) y`` (y is an integer here), ``e = n[30:23]``,
   ``f = n[22:0]``. If ``y >= 2^31`` or ``e = 255`` the result is +inf. No valid
   descriptor reaches it, because the softmax scale is positive.
5. Piecewise mantissa correction: segment ``j = f[22:20]``, offset
   ``u = f[19:0]``,
   ``f' = B[j] + ((S[j] * u) >> 20)``. The result is ``{0, e, f'}``.

The correction table (generated by ``scripts/gen_tables.py`` as the chord of
``2^23 (2^x - 1)`` over each eighth, lowered by half its largest deviation,
with ``B[0] = 0`` so that ``E(0) = 1.0``):

== ============ ============
j  B[j]         S[j]
== ============ ============
0  ``0x000000`` ``0x0B95C2``
1  ``0x0B843F`` ``0x0CA22E``
2  ``0x1824D8`` ``0x0DC6E6``
3  ``0x25EA03`` ``0x0F061D``
4  ``0x34EE3D`` ``0x106237``
5  ``0x454E66`` ``0x11DDD3``
6  ``0x5729FB`` ``0x137BCA``
7  ``0x6AA353`` ``0x153F39``
== ============ ============

The table alone is within 0.094% of ``2^x``, and the zero detector adds at
most 0.195% at the default threshold, which keeps ``E`` within the 0.5%
exp-error target over every BF16 argument in [-64, 0].

Online softmax
--------------

Per query row and head half, and per KV tile in order, with the tile's valid
keys ``k``:

.. code-block:: text

   mt    = max over valid keys of s[k]                (-inf if none)
   m_new = max(m_old, mt)                             (m_old = -inf on the first tile)
   p[k]  = valid ? E(sub(s[k], m_new)) : +0
   r     = (m_old == m_new) ? 1.0 : E(sub(m_old, m_new))
   lt    = pairwise sum of p[0..63]
   l_new = first ? lt : add(mul(l_old, r), lt)

The pairwise sum is a balanced binary tree over keys in index order:
``add(p[0], p[1])``, ``add(p[2], p[3])`` and so on, then pairs of those, six
levels in all. The test ``m_old == m_new`` compares bit patterns. A row with no valid key so
far keeps ``m = -inf`` and ``l = 0`` and produces no NaN.

P is quantized per row, head half and key group as above (``QMAX = 255``),
from the FP32 ``p`` values. Its scale is ``sp``.

Output update
-------------

For output lane ``a`` of the row, with key groups ``K`` of the tile:

.. code-block:: text

   n[K]  = sum over keys k in K of pq[k] * vq[k][a]      (exact integer)
   v[K]  = mul(i2f(n[K]), mul(sp[K], sv[a][K]))
   pv    = (one key group) ? v[0] : add(v[0], v[1])
   O     = first ? pv : add(mul(O, r), pv)

On the first tile of a query block the old accumulator is not read, so stale
contents (even NaN) never reach the result. When ``r`` is exactly 1.0 the
one detector passes ``O`` to the adder unchanged, which gives the same bits.

Normalization and output
------------------------

After the last tile of a query block, every valid row is written as

.. code-block:: text

   out[a] = bf16(mul(O[a], recip(l)))

Rows past the query length, and the inactive half of an odd head count, are
never written.

INT8 output
~~~~~~~~~~~

A job with INT8 output quantizes each row for the next projection instead of
rounding it to BF16. For each valid row and head, the FP32 values

.. code-block:: text

   x[a] = mul(O[a], recip(l))

are grouped along the lanes as Q and K are (``gw = min(g, d)`` lanes per
group, no group spanning the two heads at d = 64), and each group is
quantized with the K format of Group quantization (``QMAX = 127``,
``CINV = 0x3C010204``):

1. ``amax = max |x[a]|`` over the group, where a non-finite value counts as
   zero.
2. ``s = bf16(mul(amax, CINV))``.
3. If ``s`` is zero, every code and the stored scale are 0.
4. Otherwise ``inv = recip(s)`` and ``q[a] = clamp(rint(mul(x[a], inv)),
   -127, 127)``. A non-finite ``x[a]`` codes to 0.

So an all-zero group gives codes and a scale of 0. The memory layout of codes and scales is in Interface,
Output tensor.

Rotation and V middles
----------------------

Every job runs the steps below, and no descriptor field turns them off. They
add two preparations that change only what is quantized and give the removed
part back, so the result of attention is unchanged in real arithmetic. The
codes stay Q4, K8, P8 and V4.

* Every Q and K row is rotated by the Walsh-Hadamard matrix of its head in the
  quantizer, ahead of the group maximum. The rotation spreads a row's large
  lanes over all of its lanes, so INT4 Q loses less.
* The middle of every V group is taken out before INT4 and returns in PV
  through the sum of the group's P codes.

The Error bound section chose the pair and measures it on the model. It lowers the
worst head from 8.06% to 5.65%, and target 3 stays missed.

Rotation of Q and K
~~~~~~~~~~~~~~~~~~~

The matrix is the Walsh-Hadamard matrix of order ``d`` in Sylvester order,
``H[i][j] = (-1)^popcount(i & j)``. Every Q row of a query block and every K
row of a tile is rotated. At d = 128 a row is one head. At d = 64 the two
heads of a pair (lanes 0..63 and 64..127) are rotated separately, each by the
order-64 matrix on its own lanes. The rotation runs in block fixed point and
rounds once, at the end. For the ``d`` lanes ``x[l]`` of one head of a row:

1. Lanes. A lane is zero when it is masked (a row past the tensor end, or a
   lane of an inactive head half), when its exponent field is 0 (zero or
   subnormal) and when its exponent field is 255. An exponent of 255 also
   sets the job's non-finite flag, as in Masks and non-finite inputs. Every
   other lane has a sign ``s``, an exponent ``e`` from 1 to 254 and a 7-bit
   fraction ``f``.
2. Alignment exponent. ``E`` is the largest ``e`` over the non-zero lanes. A
   row without a non-zero lane gives +0 on every lane, and steps 3 to 5 are
   skipped.
3. Aligned integers. A non-zero lane becomes
   ``a[l] = (-1)^s * floor((128 + f) * 2^(7 - (E - e)))`` and a zero lane
   ``a[l] = 0``. The largest lanes have their significand at bits 14..7, so
   ``|a[l]| <= 32,640`` and ``a`` is a 16-bit two's complement integer. Bits
   shifted below bit 0 are dropped, which truncates the magnitude towards
   zero, and a lane with ``E - e >= 15`` becomes 0.
4. Transform. ``y[l] = sum over j of H[l][j] * a[j]``, exact. A butterfly
   stage on lane bit ``b`` replaces the pair ``l`` and ``l + 2^b`` (bit ``b``
   of ``l`` clear) by their sum and difference and adds one bit, so after
   ``k`` stages a lane has ``16 + k`` bits, and ``y`` fits 22 bits at d = 64
   and 23 bits at d = 128. Integer sums are exact, so the order of the stages
   does not change ``y``. The quantizer runs lane bits 6, 5 and 4 first and
   then bits 3 to 0 (Microarchitecture, Rotation and V middles).
5. Rounding to BF16, with ``n = 3`` for Q, ``n = 3`` for K at d = 64 and
   ``n = 4`` for K at d = 128:

   * ``y[l] = 0`` gives +0.
   * Otherwise let ``p`` be the position of the leading one of ``|y[l]|``
     (0 to 21). The significand is ``|y[l]|`` rounded to 8 significant bits,
     nearest even, where a carry to 256 gives 128 and raises ``p`` by one.
     The biased exponent is ``E + p - 14 - n`` and the sign is that of
     ``y[l]``.
   * A biased exponent below 1 gives +0.
   * A biased exponent of 255 or more gives +0 and sets the job's non-finite
     flag. Only a row with lanes above about 2^124 can reach it.

The rotated row takes the place of ``x`` in Group quantization. Step 1 there
takes the max-abs of the rotated BF16 lanes over each group of ``gw`` lanes,
and the scale, the codes, the slot layout and Scores are unchanged. ``2^-n``
is the normalization of ``H``. The two factors multiply to ``1/d`` and
``H H^T = d I``, so every rotated score equals ``q . k`` in real arithmetic
and the softmax scale ``c`` stays as it is.

The groups are taken from the rotated row. At d = 128, g = 32 gives four
groups of 32 rotated lanes. At d = 64 both g = 64 and g = 128 give one group
per head (``gw = 64``), which is also the span of the rotation, so the two
sizes give the same codes.

Rows worked through the steps, at d = 128 for Q (``n = 3``):

================================ ==========================================================
row                              result
================================ ==========================================================
every lane zero, or a row past   every rotated lane +0, so every group has scale 0 and
the tensor end                   codes 0
lane 5 = 2^100, every other      ``E = 227``. Lane 5 aligns to 16,384 and the others
lane 1.0                         (``E - e = 100``) to 0. ``y[l] = +-16,384`` with the sign
                                 ``(-1)^popcount(l & 5)``, ``p = 14`` and exponent 224, so
                                 every lane is ``+-2^97`` and every code is +-7. The 1.0
                                 lanes are lost. Without the rotation they are lost only
                                 in the group of lane 5.
lane 3 = +inf, lane 4 = 3.0,     Lane 3 is zero and sets the non-finite flag. ``E = 128``
every other lane 0               and ``a[4] = 24,576``, so ``y[l] = +-24,576`` with the sign
                                 ``(-1)^popcount(l & 4)`` and every lane is ``+-0.375``.
every lane 0x7F62 (3.0e38)       ``E = 254`` and every ``a`` is 28,928. ``y[0] =
                                 3,702,784`` (``p = 21``) and the other lanes of ``y`` are
                                 0. Lane 0 would have exponent 258, so it is +0 and sets
                                 the non-finite flag, and the row quantizes as zero.
================================ ==========================================================

At d = 64 with an odd head count, the last pair has its one head in lanes
0..63 and lanes 64..127 masked. Each head is rotated on its own lanes, so the
masked half is zero before the rotation and +0 after it, with scale 0 and
codes 0 as in the plain scheme. A rotation over all 128 lanes would spread
the active head into the masked half and mix the two heads of every pair.

V group middles
~~~~~~~~~~~~~~~

The steps below run for each lane ``a`` and key group ``K`` of a V tile
(``kw = min(g, 64)`` keys, so one or two key groups per tile at either head
dimension). A key of the tile is invalid when it is past the key length or,
in a windowed job, when its row is at or past the tile's ``vt * vh * vw``
valid tokens (Traversal, Tiles). Every other key is valid.

1. ``hi`` and ``lo`` are the largest and smallest ``v[k][a]`` over the valid
   keys ``k`` of the group, exact, in the order of Floating-point operations
   (-0 below +0). Invalid keys take no part. A subnormal element
   reads as a zero of its sign, and a non-finite element of a valid key reads
   as +0 and sets the non-finite flag. The lanes of an inactive head half
   read +0 on every key. A group without a valid key has ``hi = lo = +0``.
2. If the larger of ``|hi|`` and ``|lo|`` is 2^120 or more (a BF16 exponent
   field of 247 or more), ``mid = +0``. Otherwise
   ``mid = bf16(add(mul(hi, 0.5), mul(lo, 0.5)))``.
3. ``amax = max(|sub(hi, mid)|, |sub(lo, mid)|)``. ``sub`` is monotone in its
   first operand, so this is the largest ``|x'|`` of step 5 and needs no
   second pass over the group. It still holds when ``mul`` has flushed a tiny
   half and ``mid`` lies outside ``[lo, hi]``.
4. ``s = bf16(mul(amax, CINV))`` with the V constant. If ``s`` is zero, every
   code of the group is 0.
5. Otherwise ``inv = recip(s)``. A valid key codes
   ``clamp(rint(mul(sub(x, mid), inv)), -7, 7)``, where ``x`` is its BF16
   element widened to FP32 (+0 if non-finite). An invalid key codes 0,
   whatever ``mid`` is.

``mid`` is kept as BF16 beside ``sv`` (Microarchitecture, Rotation and V
middles). With ``mid = +0`` steps 3 to 5 are those of Group quantization, so
a group at 2^120 or more gets the scale and codes of the plain scheme. A
group whose elements all equal ``v`` has ``mid = v`` whenever
``2^-125 <= |v| < 2^120``, with scale 0 and codes 0, so it comes back
exactly.

As an example of a partial tile, take a key length of 100 at g = 32. The
second tile holds keys 64 to 99. Its key group 0 has 32 valid keys and its
key group 1 has four (keys 96 to 99), so ``hi`` and ``lo`` of group 1 come
from those four and its other 28 keys code 0. At g = 64 and g = 128 the
tile's one key group takes its 36 valid keys. A windowed edge tile is masked
the same way: with (1,8,8) tiles on a grid with W = 6, a tile of full height
holds 48 valid tokens in rows 0 to 47, and rows 48 to 63 take no part in
``hi`` and ``lo`` and code 0.

P code sums and PV
~~~~~~~~~~~~~~~~~~

The P quantizer forms, per query row, head half and key group, the sum of
the P codes, and PV forms ``u`` from it:

.. code-block:: text

   c[K] = sum over keys k in K of pq[k]        (exact, unsigned, 14 bits)
   u[K] = mul(i2f(c[K]), sp[K])

``c`` is at most 8,160 at ``kw = 32`` and 16,320 at ``kw = 64``. An invalid
key has ``p = +0`` and code 0 (Online softmax), so it adds nothing, and the
sums of one head half never see the other half's keys. ``c`` is kept in the
P word beside ``sp``, and ``u`` is formed in PV (Microarchitecture, Rotation
and V middles). ``u`` is exact, so where it is formed does not change its
bits: ``c`` has at most 14 significant bits and ``sp`` 8, ``c = 0`` gives +0,
and ``c >= 1`` needs a non-zero ``sp``, which is normal, so ``u`` never
underflows. Every finite ``p`` is at most 1.0 (a non-finite one counts as
zero), so ``sp`` is at most ``bf16(CINV) = 2^-8 * 129/128`` and ``u`` is
below 65.

The group term of Output update becomes:

.. code-block:: text

   t[K]  = mul(i2f(n[K]), mul(sp[K], sv[a][K]))
   w[K]  = mul(u[K], mid[a][K])
   v[K]  = add(t[K], w[K])
   pv    = (one key group) ? v[0] : add(v[0], v[1])

Each key group gets its middle back before the two groups are added, and the
update of ``O``, ``l``, Normalization and output and INT8 output are
unchanged. In real arithmetic ``sum over k of pq[k] * sp * (vq[k] * sv +
mid) = n * sp * sv + c * sp * mid``, so the middle returns exactly for the
quantized P and needs no correction after the division by ``l``. With
``mid = +0`` the term is ``t[K]``, except that a -0 becomes +0.

The bound of step 2 keeps ``t`` and ``w`` finite where they have opposite
signs. With ``u`` below 65 and every ``|x|`` and ``|mid|`` of the group
below 2^120, ``|w|`` is at most ``u * 2^120``, ``|t|`` at most about
``7 * u * sv``, which is about ``u * 2^120``, and ``t + w`` lies within half
a V step per key of the ``p``-weighted sum of the group's elements. So
``t``, ``w`` and ``v`` stay below 2^127, and ``pv`` is finite. Without the
bound, a group with one element at -3.4e38 and the others at +0, and a row
with ``p = 1`` on the others and 0 on that one, gives ``t = +inf`` and
``w = -inf``, and ``v`` is NaN where the plain scheme gives 0. A group at
2^120 or more has ``w = +0`` and overflows only where the plain scheme does.

At d = 64 with an odd head count the masked half has ``n = 0``, ``sv = 0`` and
``mid = +0`` on every lane, so ``v`` is +0 there and its rows are never
written, as in the plain scheme.
