Error bound
===========

Target 3 asks for a per-head relative RMS error of at most 3% against FP32
attention. The figure depends on the inputs as much as on the arithmetic, so
we fix one input generator here, with every parameter taken from a public
source of DiT attention statistics, and check the quantization scheme of the
Numerics section on it in NumPy before any RTL result exists. The parameters
were fixed before the first run and are not changed to move the result.

Input generator
---------------

The generator makes video-like latents for one head at a time. Tokens sit on a
T x H x W grid and are numbered T-major (``token = (t * H + h) * W + w``), as
in the Traversal section. Each channel of Q, K and V is a smooth
spatiotemporal field plus noise, then shifted by a channel offset and scaled by
a channel gain:

.. code-block:: text

   x[n][c] = gain[c] * (sqrt(a) * F[n][c] + sqrt(1 - a) * N[n][c] + offset[c])

``F`` is Gaussian white noise smoothed by a separable Gaussian kernel (edges
reflected) and normalized to unit variance per channel, ``N`` is unit Gaussian
noise drawn per tensor, and ``a`` is the field share. Q and K use the same
field ``F`` because both are projections of the same hidden state, which is
what makes a query attend to its neighbours. V uses a field of its own. Every
tensor is rounded to BF16 before use.

Parameters
~~~~~~~~~~

=================== ======================== ==================================================
parameter           value                    source and reasoning
=================== ======================== ==================================================
grid                4 x 16 x 24 (1,536)      [CogVideoX] section 2: a 4x temporal and 8x8
                                             spatial VAE followed by 2x2 patches turns 49
                                             frames at 480 x 720 into a 13 x 30 x 45 token
                                             grid. We keep its 2:3 aspect ratio and cut the
                                             size to four latent frames so that the run
                                             takes well under a minute.
heads               8 per head dimension     run time only; every head is drawn
                                             independently.
field smoothing     sigma 1.0 token in T,    [STA] section on attention locality: in
                    2.0 tokens in H and W    HunyuanVideo a local 3D window of 15.52% of the
                                             tokens holds 70% of the attention.
                                             [Radial] section on spatiotemporal energy decay:
                                             attention falls with spatial and with temporal
                                             distance. We give time the shorter length
                                             because one latent frame spans four video
                                             frames while one token spans 16 pixels.
field share ``a``   0.8                      [DiFlash] section IV: spatiotemporal similarity
                                             makes over 80% of the exp and update operations
                                             redundant. We read this as 80% of a channel's
                                             variance being shared with its neighbours.
K channel offset    N(0, 1.0) per channel    [SageAttention] section 4.2, smoothing K: K
                                             carries channel-wise outliers that every token
                                             shares, that is a per-channel bias. We set the
                                             spread of the bias equal to the spread across
                                             tokens (a 1-sigma offset).
Q and V offsets     N(0, 0.5) per channel    [SageAttention2] section on smoothing Q (and V in
                                             its first version): Q and V also carry a
                                             per-channel mean that is removed before low-bit
                                             quantization. SageAttention reached INT8 accuracy
                                             by smoothing K alone, so we take these offsets
                                             at half the K offset.
channel gain        exp(N(0, 0.5)) per       [SmoothQuant] section 3: activation magnitudes
                    channel, fixed over      differ by channel and the large ones stay in the
                    tokens                   same channels across tokens. [ViDiT-Q] reports
                                             channel imbalance as one source of DiT
                                             quantization error. A log-normal spread of 0.5
                                             gives a 2.7x ratio between channels one sigma
                                             either side of the median.
seeds               20240601 + d (video),    fixed; NumPy ``default_rng``
                    20240602 + d (Gaussian)
=================== ======================== ==================================================

Sources:

* [CogVideoX] "CogVideoX: Text-to-Video Diffusion Models with an Expert
  Transformer", section 2 (3D causal VAE and patchification).
* [STA] "Fast Video Generation with Sliding Tile Attention", the section on
  attention locality in video DiTs.
* [Radial] "Radial Attention: O(n log n) Sparse Attention with Energy Decay
  for Long Video Generation", the section on spatiotemporal energy decay.
* [DiFlash] "DiFlash: A 13.70TOPS/W 156.05Pixels/mJ Video Generation
  Accelerator with Bubble-Free Online-Quantized FlashAttention and Query-Reuse
  Sliding-Tile Attention", section IV.
* [SageAttention] "SageAttention: Accurate 8-Bit Attention for Plug-and-play
  Inference Acceleration", section 4.2.
* [SageAttention2] "SageAttention2: Efficient Attention with Thorough Outlier
  Smoothing and Per-thread INT4 Quantization", the section on smoothing Q.
* [SmoothQuant] "SmoothQuant: Accurate and Efficient Post-Training
  Quantization for Large Language Models", section 3.
* [ViDiT-Q] "ViDiT-Q: Efficient and Accurate Quantization of Diffusion
  Transformers for Image and Video Generation", the analysis of quantization
  error sources.

As a check of the locality, the generator puts 84% (d = 64) and 94% (d = 128)
of the FP32 attention of head 0 inside a window of +-1 frame and +-4 tokens in
H and W, which covers 10.3% of the tokens. That is more local than the STA
measurement, so each output row averages over fewer keys than in HunyuanVideo.

Pre-check
---------

The pre-check runs the scheme of the Numerics section in float32 NumPy: BF16
scales from max-abs times ``CINV``, INT4 Q and V, INT8 K, unsigned 8-bit P,
group sums scaled by the scale products, the fixed summation order of the
group terms, the online softmax over 64-key tiles with the piecewise exp table
and the default zero threshold, P quantized after each tile, the update
``O * r + pv``, and ``bf16(O * (1 / l))``. It is not bit-exact: the reciprocal
is a float32 division. The reference is FP32 softmax attention with the
default scale ``1/sqrt(d)`` on the same BF16 inputs. The error of a head is
``||out - ref|| / ||ref||`` over all its tokens and lanes.

The command is ``python3 scripts/precheck_quant.py`` (NumPy only, about 15 s).
It used 1,536 tokens and 8 heads per head dimension.

Results
~~~~~~~

Per-head relative RMS error in percent:

=========== ==== ==== ======== =========
inputs      d    g    max      mean
=========== ==== ==== ======== =========
video-like  64   32   7.18     6.33
video-like  64   64   8.06     7.18
video-like  64   128  8.06     7.18
video-like  128  32   5.99     5.59
video-like  128  64   6.75     6.19
video-like  128  128  7.40     6.70
Gaussian    64   32   14.48    14.03
Gaussian    64   64   16.11    15.41
Gaussian    64   128  16.11    15.41
Gaussian    128  32   14.34    13.78
Gaussian    128  64   15.79    15.30
Gaussian    128  128  16.53    16.01
=========== ==== ==== ======== =========

At d = 64 a group never spans more than 64 lanes, so g = 64 and g = 128 give
the same Q and K groups, and the key groups of V and P are capped at 64 as
well.

**The target of 3% is missed on the video-like generator in every
configuration.** The mean error is 5.6% to 7.2% and the worst head reaches
8.1%. The i.i.d. Gaussian figures (13.8% to 16.5%) are reported for
comparison only and are not the target.

Where the error comes from
~~~~~~~~~~~~~~~~~~~~~~~~~~

``python3 scripts/precheck_quant.py --breakdown`` quantizes one tensor at a
time on the video-like inputs at g = 32:

=============== ====================== ======================
quantized       mean at d = 64 (%)     mean at d = 128 (%)
=============== ====================== ======================
none            0.17                   0.17
Q only          4.92                   3.51
K only          0.46                   0.38
V only          3.96                   4.32
P only          0.24                   0.23
all             6.33                   5.59
=============== ====================== ======================

With nothing quantized the exp table and the BF16 output leave 0.17%. INT4 Q
and INT4 V each cost about 4%, and INT8 K and 8-bit P stay below 0.5%. V
matters here because attention on these inputs is local, so the INT4 noise of
V is averaged over few keys.

Smoothing
---------

The bit widths stay as they are, so we checked preparations that change only
what is quantized and give the removed part back exactly, so that the softmax
result is unchanged in real arithmetic. Every vector or factor is taken from
the first query block (128 rows) or the first KV tile (64 keys) of the head
and held for the rest of the head. Any fixed vector keeps the result exact, so
no pass over the sequence is needed.

================= ==============================================================
preparation       what is moved and where it comes back
================= ==============================================================
``v-mean``        [SageAttention2]: the channel mean of V over the first tile is
                  subtracted before INT4 and added to every output lane after
                  the division by ``l``.
``v-mid``         As ``v-mean`` with the middle ``(max + min) / 2`` of the first
                  tile, which the max and min statistic gives without a sum.
``v-group``       The V smoothing of [SageAttention2] taken per lane and key
                  group: the group middle ``bf16((max + min) / 2)`` is subtracted
                  before INT4 and returns in PV as the sum of the group's P
                  codes times ``sp`` times the middle.
``q-mean``        [SageAttention2]: the channel mean of Q over the first block
                  is subtracted, and its dot product with each dequantized K row
                  is added to that key's score.
``k-mean``        [SageAttention] section 4.2: the channel mean of K over the
                  first tile is subtracted. It shifts every score of a row by
                  the same amount, so nothing is given back.
``q-smooth``      [SmoothQuant] section 4: lane ``l`` of Q is divided and lane
                  ``l`` of K multiplied by ``2^e[l]``, with ``e`` the rounded
                  ``a * log2 max|q| - (1 - a) * log2 max|k|`` on the exponents
                  of the two maxima, migration strength ``a = 0.5``. A power of
                  two keeps QK exact in BF16.
``q-smooth75``    As ``q-smooth`` with ``a = 0.75``.
================= ==============================================================

The sum of the P codes is what makes ``v-group`` exact for the quantized P:
``sum pq[k] * sp * (vq[k] * sv + mid) = n * sp * sv + (sum pq[k]) * sp * mid``.
``v-mean`` and ``v-mid`` add the mean after the division by ``l``, which is the
sum of the FP32 ``p`` and not of the 8-bit codes. They are exact for the FP32
weights, and against the quantized P they differ from the unsmoothed scheme by
``mean * (1 - sum(pq * sp) / l)``, which moves the result towards the FP32
reference rather than away from it.

The command is ``python3 scripts/precheck_quant.py --smoothing none v-mean
v-mid v-group q-mean k-mean q-smooth q-smooth75 q-smooth75+v-group
q-smooth75+v-group+q-mean q-smooth75+v-group+q-mean+k-mean`` (NumPy only,
about three minutes of CPU time). It prints the per-head relative RMS error in
percent on the video-like inputs, worst head and mean over 8 heads:

=================================== ============ ============ ============ ============ ============
preparation                         64, g = 32   64, g = 64   128, g = 32  128, g = 64  128, g = 128
=================================== ============ ============ ============ ============ ============
none                                7.18 / 6.33  8.06 / 7.18  5.99 / 5.59  6.75 / 6.19  7.40 / 6.70
v-mean                              7.27 / 6.28  8.10 / 7.12  5.99 / 5.51  6.72 / 6.12  7.35 / 6.63
v-mid                               7.29 / 6.33  8.14 / 7.18  6.03 / 5.56  6.79 / 6.16  7.43 / 6.67
v-group                             6.63 / 5.72  7.59 / 6.61  5.21 / 4.74  6.00 / 5.42  6.72 / 5.98
q-mean                              7.08 / 6.37  8.73 / 7.29  6.17 / 5.52  6.93 / 6.14  7.51 / 6.52
k-mean                              7.18 / 6.33  8.11 / 7.18  6.00 / 5.59  6.74 / 6.19  7.40 / 6.70
q-smooth                            6.74 / 5.87  7.87 / 6.68  5.90 / 5.35  6.54 / 5.85  7.16 / 6.22
q-smooth75                          6.60 / 5.92  7.51 / 6.66  5.68 / 5.29  6.27 / 5.78  6.53 / 6.05
q-smooth75 + v-group                5.96 / 5.24  7.01 / 6.03  4.77 / 4.38  5.38 / 4.93  5.74 / 5.23
q-smooth75 + v-group + q-mean       5.72 / 5.14  6.58 / 5.86  4.66 / 4.30  5.25 / 4.83  5.75 / 5.11
all but q-smooth and the V means    5.73 / 5.14  6.60 / 5.86  4.66 / 4.29  5.24 / 4.83  5.71 / 5.10
=================================== ============ ============ ============ ============ ============

The last row is ``q-smooth75 + v-group + q-mean + k-mean``.

**No combination reaches 3% on any configuration.** The best one leaves a
worst head of 6.58% (d = 64, g = 64) and 4.66% (d = 128, g = 32). The channel
means do little on these inputs: their offsets are half the token spread, and
the mean of the first block or tile also carries the local value of the
smooth field, which is wrong for the rest of the head. The group middle of V
and the Q-to-K smoothing factors are the only preparations that pay.

The per-tensor floor shows why none of these preparations can close the gap.
``python3 scripts/precheck_quant.py --smoothing none v-mid v-group --exact qkp``
and ``... --smoothing none q-smooth q-smooth75 --exact kvp`` quantize V alone
and Q alone (about a minute of CPU time each):

=============================== ============ ============ ============ ============ ============
quantized, preparation          64, g = 32   64, g = 64   128, g = 32  128, g = 64  128, g = 128
=============================== ============ ============ ============ ============ ============
V alone, none                   4.38 / 3.96  4.63 / 4.24  4.44 / 4.32  4.76 / 4.58  4.76 / 4.58
V alone, v-mid                  4.46 / 3.97  4.73 / 4.23  4.45 / 4.28  4.69 / 4.53  4.69 / 4.53
V alone, v-group                3.23 / 2.89  3.53 / 3.19  3.26 / 3.15  3.56 / 3.45  3.56 / 3.45
Q alone, none                   5.84 / 4.92  6.81 / 5.76  4.05 / 3.51  4.86 / 4.14  5.67 / 4.84
Q alone, q-smooth               5.47 / 4.28  6.58 / 5.10  3.86 / 3.11  4.47 / 3.61  5.34 / 4.16
Q alone, q-smooth75             4.98 / 4.35  6.17 / 5.09  3.51 / 3.02  3.98 / 3.47  4.48 / 3.90
=============================== ============ ============ ============ ============ ============

With Q, K and P exact, INT4 V with its best preparation still exceeds 3% on
the worst head of every configuration, so no preparation of Q alone can bring
the total under the target. The V term itself has to fall, which is what the
token layout below does.

Rotation, block means and tile layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel vectors above cannot follow the smooth field, and the Q-to-K
factors only move lane spread that a rotation removes outright. We tried three
further kinds of exact preparation: an orthogonal rotation of the head
dimension, Q means per query block, and a token order in which a V key group
holds neighbouring tokens.

==================== ==========================================================
preparation          what is moved and where it comes back
==================== ==========================================================
``rot``              [QuaRot] section 4 and the attention rotations of
                     [SpinQuant]: every Q, K and V row is multiplied by the
                     orthonormal Walsh-Hadamard matrix ``H`` of the head
                     (Sylvester order). ``QK^T`` is unchanged because
                     ``H H^T = I``, and every output row is multiplied by
                     ``H^T`` after the division by ``l``.
``rot-qk``           As ``rot`` for Q and K only, so V and the output are
                     untouched.
``rot-group``        As ``rot`` with one Hadamard block per Q and K lane group
                     (``gw`` lanes) instead of one over the head.
``rot-qk-signs``     As ``rot-qk`` with a fixed random sign per lane ahead of
                     ``H``, the randomized Hadamard of [QuaRot]. The signs are
                     drawn once from seed 20240603 + d.
``q-block``          The per-block Q smoothing of [SageAttention2]: the channel
                     mean of each 128-row query block is subtracted from its
                     own rows and returns as a score bias, its dot product with
                     each dequantized K row.
``q-half``           As ``q-block`` per 64-row half, the unit in which a block is
                     fetched.
``v-tile``           As ``v-group`` with the channel mean of the 64-key tile in
                     place of the group middle.
``layout-4x4x4``     The token tiles of [STA]: Q, K and V are stored tile by
                     tile, with 4 x 4 x 4 tiles of the grid in T-major order and
                     the tokens T-major within a tile, which is the order in
                     which a windowed job fetches them. Output rows are put back
                     in grid order. Softmax attention does not depend on the
                     order of the keys, so the result is unchanged. A V key
                     group then holds a 2 x 4 x 4 box (g = 32) or the whole tile
                     instead of 32 or 64 tokens along W, and a query block is a
                     4 x 4 x 8 box.
``layout-2x4x8``,    As ``layout-4x4x4`` with those tile shapes.
``layout-1x8x8``
==================== ==========================================================

The rotation is computed in float64 and the rotated rows are rounded to BF16
as the quantizer input. With every tensor left unquantized, head 0 at d = 64
and g = 32 gives 0.21% with a rotation and 0.16% with any other preparation.
The hardware each preparation would add is:

==================== ==========================================================
preparation          added hardware
==================== ==========================================================
``rot-qk``           In ``cit_kvq``, a fast Walsh-Hadamard transform on every Q
                     and K row, log2 d integer butterfly stages (6 or 7) on
                     rows aligned to their largest exponent, no multiplier and
                     no FP32 adder. The normalization is an exponent offset
                     (2^-3 on Q and K at d = 64, 2^-3 on Q and 2^-4 on K at
                     d = 128).
``rot``              ``rot-qk`` plus the same transform on every V row in
                     ``cit_kvq`` and on every output row in ``cit_post``.
``rot-group``        As ``rot`` with log2 ``gw`` adders per lane.
``rot-qk-signs``     As ``rot-qk`` plus a sign flip per lane.
``q-block``          In ``cit_kvq``, an accumulator per lane for the block sum,
                     a subtractor per Q element and d BF16 words per block. The
                     bias is one more row of BF16 dot products against every
                     key (one row in 128, d multipliers and an adder tree per
                     core) and an adder on every score.
``q-half``           As ``q-block`` with two means per block (two rows in 128,
                     2d words).
``v-tile``           As ``v-group`` with a sum per lane over the tile in place
                     of the max and min.
``layout-*``         Nothing in the engine. The host writes Q, K and V tile by
                     tile and reads O back in the same order. On a grid of at
                     most 8 tiles per dimension, a windowed job whose window
                     covers the grid fetches the keys in the same order.
==================== ==========================================================

The command is ``python3 scripts/precheck_quant.py --smoothing`` followed by
the rows of the table below, joined with ``+`` as in the first round. It runs
the five configurations of a row on two processes (``--jobs``) and took
15 minutes for the 24 rows on a shared, loaded machine. Per-head relative
RMS error in percent on the video-like inputs, worst head and mean over 8
heads:

============================================== ============ ============ ============ ============ ============
preparation                                    64, g = 32   64, g = 64   128, g = 32  128, g = 64  128, g = 128
============================================== ============ ============ ============ ============ ============
none                                           7.18 / 6.33  8.06 / 7.18  5.99 / 5.59  6.75 / 6.19  7.40 / 6.70
q-smooth75 + v-group                           5.96 / 5.24  7.01 / 6.03  4.77 / 4.38  5.38 / 4.93  5.74 / 5.23
rot                                            5.93 / 5.43  6.37 / 5.88  5.33 / 5.09  5.68 / 5.48  5.81 / 5.61
rot-qk                                         5.89 / 5.47  6.36 / 5.92  5.31 / 5.10  5.72 / 5.47  5.82 / 5.60
rot-group                                      5.84 / 5.43  6.37 / 5.88  5.30 / 5.10  5.79 / 5.50  5.81 / 5.61
rot-qk-signs                                   5.87 / 5.46  6.53 / 5.97  5.28 / 5.10  5.84 / 5.50  6.02 / 5.65
q-block                                        6.47 / 5.84  7.47 / 6.60  5.58 / 5.22  6.12 / 5.72  6.77 / 6.11
v-tile                                         6.95 / 5.98  7.80 / 6.84  5.54 / 5.11  6.28 / 5.73  6.95 / 6.27
layout-4x4x4 + v-group                         6.22 / 5.32  7.41 / 6.38  4.61 / 4.17  5.68 / 5.08  6.41 / 5.68
layout-2x4x8 + v-group                         6.32 / 5.42  7.38 / 6.34  4.75 / 4.31  5.64 / 5.02  6.38 / 5.63
layout-1x8x8 + v-group                         6.32 / 5.42  7.43 / 6.42  4.75 / 4.31  5.80 / 5.20  6.52 / 5.78
rot-qk + v-group                               5.16 / 4.74  5.66 / 5.21  4.41 / 4.14  4.82 / 4.57  4.95 / 4.72
q-smooth75 + rot-qk + v-group                  5.33 / 4.65  5.74 / 5.17  4.38 / 4.07  4.89 / 4.50  5.06 / 4.67
rot-qk + q-block + v-group                     4.65 / 4.27  5.02 / 4.69  4.09 / 3.87  4.44 / 4.25  4.53 / 4.36
rot-qk + q-half + v-group                      4.51 / 4.20  4.95 / 4.60  3.94 / 3.81  4.35 / 4.19  4.50 / 4.31
layout-4x4x4 + q-smooth75 + v-group            5.45 / 4.64  6.70 / 5.56  4.32 / 3.85  5.29 / 4.65  5.75 / 5.04
layout-4x4x4 + rot-qk + v-group                4.59 / 4.25  5.33 / 4.92  3.76 / 3.47  4.42 / 4.18  4.56 / 4.34
layout-4x4x4 + rot-qk + q-block + v-group      3.76 / 3.52  4.48 / 4.16  3.16 / 3.00  3.92 / 3.70  4.03 / 3.82
layout-4x4x4 + rot + q-block + v-group         3.77 / 3.52  4.45 / 4.17  3.14 / 3.00  3.92 / 3.71  4.04 / 3.82
layout-2x4x8 + rot-qk + q-block + v-group      4.09 / 3.80  4.51 / 4.23  3.42 / 3.24  3.88 / 3.66  4.04 / 3.79
layout-1x8x8 + rot-qk + q-block + v-group      4.16 / 3.85  4.73 / 4.41  3.54 / 3.30  4.13 / 3.93  4.29 / 4.05
layout-4x4x4 + rot-qk + q-half + v-tile        4.07 / 3.82  4.59 / 4.27  3.56 / 3.44  4.03 / 3.89  4.13 / 3.99
layout-4x4x4 + rot-qk-signs + q-half + v-group 3.67 / 3.35  4.41 / 4.05  3.06 / 2.90  3.77 / 3.60  3.83 / 3.68
layout-4x4x4 + rot-qk + q-half + v-group       3.56 / 3.36  4.26 / 3.99  3.03 / 2.88  3.74 / 3.58  3.83 / 3.68
============================================== ============ ============ ============ ============ ============

Rotating Q and K is the largest single step (8.06% to 6.36% at d = 64,
g = 64). Rotating V as well moves the worst head by 0.1% at most, because V
already has one scale per lane, and the random signs and the per-group blocks
do no better than the plain Hadamard. Adding the Q-to-K factors to the
rotation makes it slightly worse. The Q means per block pay most with the tile
layout, where a block is a compact box and its mean follows the field. The
tile layout alone lowers the worst head only a little, but with ``v-group`` it
is what brings INT4 V to 2.2% to 2.3% at g = 32 and 3.0% at g = 64 and 128.

The terms of the best row, one tensor quantized at a time (``--terms``), worst
head in percent, next to those of the unprepared scheme and of the first
round's choice:

======================================== ====== ====== ======= ======= ========
preparation, quantized                   64/32  64/64  128/32  128/64  128/128
======================================== ====== ====== ======= ======= ========
none, Q alone                            5.84   6.81   4.05    4.86    5.67
none, V alone                            4.38   4.63   4.44    4.76    4.76
none, K alone                            0.65   0.76   0.41    0.46    0.54
none, P alone                            0.25   0.30   0.23    0.28    0.28
``q-smooth75 + v-group``, Q alone        4.98   6.17   3.51    3.98    4.48
``q-smooth75 + v-group``, V alone        3.23   3.53   3.26    3.56    3.56
``q-smooth75 + v-group``, K alone        0.54   0.77   0.49    0.62    0.72
``q-smooth75 + v-group``, P alone        0.25   0.30   0.23    0.28    0.28
best, Q alone                            2.92   3.28   1.97    2.22    2.38
best, V alone                            2.21   2.99   2.30    3.01    3.01
best, K alone                            0.43   0.43   0.36    0.38    0.39
best, P alone                            0.33   0.38   0.31    0.35    0.35
best, all                                3.56   4.26   3.03    3.74    3.83
======================================== ====== ====== ======= ======= ========

Here "best" is ``layout-4x4x4 + rot-qk + q-half + v-group``, and the column
heads give d and g. The command is ``python3 scripts/precheck_quant.py --terms
none q-smooth75+v-group layout-4x4x4+rot-qk+q-half+v-group``.

Without preparation INT4 Q is the largest term except at d = 128, g = 32,
where INT4 V is, and with ``q-smooth75 + v-group`` Q is the largest term in
every configuration. With the best scheme Q still leads at d = 64 and V leads
at d = 128. K and P stay below 0.8% throughout.

**No scheme reaches 3% on every head of any configuration, so target 3 stays
missed.** The best, ``layout-4x4x4 + rot-qk + q-half + v-group``, leaves a
worst head of 3.56% (d = 64, g = 32), 4.26% (64, 64), 3.03% (128, 32), 3.74%
(128, 64) and 3.83% (128, 128). The closest configuration is d = 128, g = 32
and the furthest d = 64, g = 64, where INT4 Q (3.3% alone) and INT4 V (3.0%
alone) would both have to fall by about a third.

Chosen scheme
~~~~~~~~~~~~~

We specify ``rot-qk + v-group`` in Numerics, Rotation and V middles. It gives
most of what any combination gives for the least hardware: a Walsh-Hadamard
transform of every Q and K row in the quantizer, a max and min per V group in
place of the max-abs, one more BF16 word per V group, a sum of the P codes per
group and two small multiplies and an add per group term of PV. It takes the
place of ``q-smooth75 + v-group``, whose Q-to-K factors only move the lane
spread that the rotation removes. With the rotation the worst head falls to 5.66%
against 7.01%, and adding the factors to it makes the worst head slightly
worse in four of the five configurations.

Two further steps pay but are not specified. The Q means per block or half
block (``q-block``, ``q-half``) take another 0.3% to 0.7% off the worst head,
but they need a dot product per key and an adder on every score. The tile
layout costs nothing in the engine and helps every scheme that keeps
``v-group``, but it is a choice of the host's tensor order.

Pre-check of the specified scheme
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below are the NumPy pre-check that was made before the scheme
was modelled. The bit-exact figures of the model are in Measurement.

The ``rot-qk`` rows above rotate in float64 with the factor ``1/sqrt(d)`` on
both Q and K and round once to BF16. The preparation ``rot-qk-fixed`` follows
the specification instead: each row of a head is aligned to its largest
exponent with the magnitudes truncated, transformed exactly in integers and
rounded once to BF16, nearest even, with the exponent offsets 2^-3 and 2^-4.
``v-group`` takes the middle as ``bf16(add(mul(hi, 0.5), mul(lo, 0.5)))``,
which gives the same bits as the first round's ``(max + min) / 2`` on these
inputs, and as +0 when the larger of ``|hi|`` and ``|lo|`` is 2^120 or more,
which no element of these inputs reaches (the largest is below 32). Every
token of the generator is valid, so no key is masked. The rest is the float
pre-check of this section, with the reciprocal a float32 division.

The command is ``python3 scripts/precheck_quant.py --smoothing none
rot-qk+v-group rot-qk-fixed+v-group`` (NumPy only, about a minute on two
processes). Per-head relative RMS error in percent on the video-like inputs,
worst head and mean over 8 heads:

============================== ============ ============ ============ ============ ============
preparation                    64, g = 32   64, g = 64   128, g = 32  128, g = 64  128, g = 128
============================== ============ ============ ============ ============ ============
none                           7.18 / 6.33  8.06 / 7.18  5.99 / 5.59  6.75 / 6.19  7.40 / 6.70
rot-qk + v-group               5.16 / 4.74  5.66 / 5.21  4.41 / 4.14  4.82 / 4.57  4.95 / 4.72
rot-qk-fixed + v-group         5.16 / 4.74  5.65 / 5.21  4.38 / 4.14  4.83 / 4.57  4.99 / 4.72
============================== ============ ============ ============ ============ ============

At d = 64, g = 128 gives the groups of g = 64 (Numerics, Groups), so it is
not listed. The block fixed-point rotation moves the worst head by 0.04% at
most against the float64 rotation, and the means do not move. The run after
the 2^120 bound on the middle was added gave the same figures.

``python3 scripts/precheck_quant.py --terms rot-qk-fixed+v-group`` quantizes
one tensor at a time (about two minutes), worst head in percent:

=========== ====== ====== ======= ======= ========
quantized   64/32  64/64  128/32  128/64  128/128
=========== ====== ====== ======= ======= ========
Q alone     4.05   4.50   2.98    3.26    3.48
K alone     0.43   0.43   0.35    0.38    0.40
V alone     3.24   3.54   3.26    3.56    3.56
P alone     0.28   0.33   0.26    0.30    0.30
all         5.16   5.65   4.38    4.83    4.99
=========== ====== ====== ======= ======= ========

**Target 3 stays missed with the specified scheme.** Its worst head is 4.38%
to 5.65% against 5.99% to 8.06% for the plain scheme. INT4 V alone is above
3% on the worst head of every configuration, so no preparation of Q alone can
close the gap.

Sources for this section:

* [SageAttention2], the sections on smoothing Q and V.
* [SageAttention], section 4.2, smoothing K.
* [SmoothQuant], section 4, the migration strength ``alpha``.
* [QuaRot] "QuaRot: Outlier-Free 4-Bit Inference in Rotated LLMs", section 4,
  the Hadamard rotation of queries, keys and values in the attention block.
* [SpinQuant] "SpinQuant: LLM Quantization with Learned Rotations", the
  section on rotation parameterizations (the per-head rotation of values and
  the online Hadamard rotation of queries and keys).
* [STA], the section that introduces tiles of tokens.

Measurement
-----------

``make error-bound`` runs the generator through the C++ model, which follows
the Numerics section bit for bit, and compares each head with the FP32
reference of the pre-check (onnxruntime, ``1/sqrt(d)``, the same BF16
inputs). Every configuration runs twice: with the built scheme
(``rot-qk + v-group``, as specified in Numerics, Rotation and V middles) and
with the plain scheme, which the model keeps as an option for this comparison
only. No descriptor field reaches that option. Target 3 is judged on the
built scheme. A miss makes the script exit with 3, which
``ERROR_BOUND_KNOWN_MISS=1`` reports as the listed known issue, and any other
failure still fails the target. The two schemes of a configuration run at
once, and the whole target took 105 s on a loaded machine.

Per-head relative RMS error in percent over 8 heads of 1,536 tokens:

========== ==== ==== ========= ====== ====== =======================================
inputs     d    g    scheme    max    mean   per head
========== ==== ==== ========= ====== ====== =======================================
video-like 64   32   built     5.16   4.74   4.51 4.91 5.16 4.79 4.57 5.02 4.97 3.98
video-like 64   32   plain     7.18   6.33   6.25 5.94 7.18 5.94 6.38 6.56 7.05 5.36
video-like 64   64   built     5.65   5.21   5.03 5.29 5.65 5.23 5.08 5.52 5.52 4.39
video-like 64   64   plain     8.06   7.18   6.95 6.68 8.05 6.77 7.12 7.71 8.06 6.13
video-like 64   128  built     5.65   5.21   as g = 64
video-like 64   128  plain     8.06   7.18   as g = 64
video-like 128  32   built     4.38   4.14   4.17 4.09 4.05 3.94 4.34 4.06 4.38 4.10
video-like 128  32   plain     5.99   5.59   5.99 5.51 5.34 5.31 5.74 5.49 5.72 5.62
video-like 128  64   built     4.83   4.57   4.50 4.58 4.45 4.37 4.74 4.52 4.83 4.58
video-like 128  64   plain     6.75   6.19   6.75 6.04 5.81 5.87 6.49 6.04 6.40 6.15
video-like 128  128  built     4.99   4.72   4.67 4.72 4.59 4.50 4.89 4.69 4.99 4.73
video-like 128  128  plain     7.40   6.70   7.40 6.57 6.28 6.43 7.17 6.32 6.79 6.65
Gaussian   64   32   built     13.42  12.92
Gaussian   64   32   plain     14.48  14.03
Gaussian   64   64   built     15.31  14.66
Gaussian   64   64   plain     16.11  15.41
Gaussian   64   128  built     15.31  14.66
Gaussian   64   128  plain     16.11  15.41
Gaussian   128  32   built     13.24  12.86
Gaussian   128  32   plain     14.34  13.78
Gaussian   128  64   built     14.98  14.45
Gaussian   128  64   plain     15.79  15.30
Gaussian   128  128  built     15.77  15.23
Gaussian   128  128  plain     16.53  16.01
========== ==== ==== ========= ====== ====== =======================================

The built scheme gives the worst heads and means of the ``rot-qk-fixed +
v-group`` pre-check to the second decimal, and the plain scheme those of
Results, so both float pre-checks agree with the bit-exact model. The float64
rotation of the first round (5.16, 5.66, 4.41, 4.82 and 4.95% worst head)
differs from the built one by 0.04% at most.

**Target 3 stays missed on the built scheme.** Its worst head is 4.38%
(d = 128, g = 32) to 5.65% (d = 64, g = 64 and 128), against 5.99% to 8.06%
for the plain scheme. The figures come from the model. The RTL of the
rotation and the middles is checked against it by the top-level tests, and
the ``generator`` test runs two heads of these inputs through the RTL.
