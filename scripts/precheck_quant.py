#!/usr/bin/env python3

import argparse
import os
import time
from concurrent.futures import ProcessPoolExecutor

# The matrices here are small, and a threaded BLAS spends far longer waking its threads than multiplying.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

# GENERATOR PARAMETERS
GRID = (4, 16, 24)  # T, H, W latent tokens; token = (t * H + h) * W + w
HEADS = 8
FIELD_SIGMA = (1.0, 2.0, 2.0)  # Gaussian smoothing of the shared field, in tokens (t, h, w)
FIELD_SHARE = 0.8  # share of a channel's variance carried by the smooth field
OFFSET_SIGMA = {"q": 0.5, "k": 1.0, "v": 0.5}  # channel offset spread, in units of the token spread
GAIN_LOG_SIGMA = 0.5  # channel gains are exp(N(0, GAIN_LOG_SIGMA^2))
SEED_GENERATOR = 20240601
SEED_GAUSSIAN = 20240602

# NUMERICS CONSTANTS
TILE_KEYS = 64
QMAX = {"q": 7, "k": 127, "v": 7, "p": 255}
CINV_BITS = {"q": 0x3E124925, "k": 0x3C010204, "v": 0x3E124925, "p": 0x3B808081}
SOFTMAX_SCALE_BITS = {128: 0x3DB504F3, 64: 0x3E000000}
LOG2E_BITS = 0x3FB8AA3B
ZERO_THRESHOLD = np.float32(2.0**-9)
EXP_B = np.array([0x000000, 0x0B843F, 0x1824D8, 0x25EA03, 0x34EE3D, 0x454E66, 0x5729FB, 0x6AA353], np.uint64)
EXP_S = np.array([0x0B95C2, 0x0CA22E, 0x0DC6E6, 0x0F061D, 0x106237, 0x11DDD3, 0x137BCA, 0x153F39], np.uint64)

F32 = np.float32


def f32_from_bits(bits):
    return np.array([bits], np.uint32).view(np.float32)[0]


def bf16(x):
    """Round float32 to BF16, nearest even, kept in float32."""
    bits = np.asarray(x, np.float32).view(np.uint32).astype(np.uint64)
    rounded = (bits + 0x7FFF + ((bits >> 16) & 1)) & 0xFFFF0000
    return rounded.astype(np.uint32).view(np.float32)


# INPUTS
def smoothing_matrix(length, sigma):
    """Gaussian smoothing along one axis with reflected edges."""
    radius = int(np.ceil(3 * sigma))
    taps = np.exp(-0.5 * (np.arange(-radius, radius + 1) / sigma) ** 2)
    taps /= taps.sum()
    matrix = np.zeros((length, length))
    for position in range(length):
        for offset, weight in zip(range(-radius, radius + 1), taps):
            source = position + offset
            while source < 0 or source >= length:
                source = -source - 1 if source < 0 else 2 * length - 1 - source
            matrix[position, source] += weight
    return matrix


def smooth_field(rng, channels):
    """Unit-variance Gaussian random field over the grid, one per channel."""
    field = rng.standard_normal(GRID + (channels,))
    for axis, (length, sigma) in enumerate(zip(GRID, FIELD_SIGMA)):
        field = np.moveaxis(np.tensordot(smoothing_matrix(length, sigma), field, axes=(1, axis)), 0, axis)
    field /= field.std(axis=(0, 1, 2), keepdims=True)
    return field.reshape(-1, channels)


def video_like_head(rng, d):
    """Q, K and V of one head; Q and K share their smooth part because both project the same hidden state."""
    shared = smooth_field(rng, d)
    value_field = smooth_field(rng, d)
    tokens = shared.shape[0]
    tensors = {}
    for name, base in (("q", shared), ("k", shared), ("v", value_field)):
        noise = rng.standard_normal((tokens, d))
        mixed = np.sqrt(FIELD_SHARE) * base + np.sqrt(1.0 - FIELD_SHARE) * noise
        gains = np.exp(GAIN_LOG_SIGMA * rng.standard_normal(d))
        offsets = OFFSET_SIGMA[name] * rng.standard_normal(d)
        tensors[name] = bf16(((mixed + offsets) * gains).astype(np.float32))
    return tensors


def gaussian_head(rng, d):
    tokens = int(np.prod(GRID))
    return {name: bf16(rng.standard_normal((tokens, d)).astype(np.float32)) for name in ("q", "k", "v")}


# QUANTIZATION
def quantize_groups(x, kind, axis_groups, exact=False):
    """Group max-abs quantization; axis_groups reshapes x so that groups are the last axis."""
    grouped = axis_groups(x)
    if exact:
        return grouped.astype(F32), np.ones(grouped.shape[:-1], F32)
    amax = np.abs(grouped).max(axis=-1, keepdims=True)
    scale = bf16(amax * f32_from_bits(CINV_BITS[kind]))
    with np.errstate(divide="ignore"):
        inverse = np.where(scale > 0, F32(1.0) / np.where(scale > 0, scale, F32(1.0)), F32(0.0)).astype(F32)
    low = 0 if kind == "p" else -QMAX[kind]
    codes = np.clip(np.rint(grouped * inverse), low, QMAX[kind]).astype(F32)
    return codes, scale[..., 0]


def exp_approx(t, alpha):
    """E(t) for t <= 0 with the piecewise mantissa table and the zero detector."""
    t = np.asarray(t, F32)
    y = (t * alpha + F32(127 * 2**23)).astype(F32)
    result = np.zeros(t.shape, F32)
    live = np.isfinite(y) & (y >= F32(2**23))
    n = np.where(live, y, F32(2**23)).astype(np.uint64)
    exponent = (n >> 23) & 0xFF
    fraction = n & 0x7FFFFF
    segment = fraction >> 20
    offset = fraction & 0xFFFFF
    corrected = EXP_B[segment] + ((EXP_S[segment] * offset) >> 20)
    bits = ((exponent << 23) | corrected).astype(np.uint32)
    result = np.where(live, bits.view(np.float32), result)
    return np.where(np.abs(t) < ZERO_THRESHOLD, F32(1.0), result).astype(F32)


def pairwise_sum(values):
    """Balanced tree over the last axis in index order."""
    while values.shape[-1] > 1:
        values = (values[..., 0::2] + values[..., 1::2]).astype(F32)
    return values[..., 0]


# SMOOTHING
# Each preparation is exact in real arithmetic: what is taken from Q, K or V before quantization is
# given back after it. Vectors and factors come from the first query block or KV tile of the head,
# except the per-block, per-tile and per-group ones, which are taken from their own block, tile or group.
BLOCK_ROWS = 128
SMOOTH_ALPHA = {"q-smooth": 0.5, "q-smooth75": 0.75}
LAYOUTS = {"layout-1x8x8": (1, 8, 8), "layout-2x4x8": (2, 4, 8), "layout-4x4x4": (4, 4, 4)}
ROTATIONS = ("rot", "rot-qk", "rot-qk-fixed", "rot-qk-signs", "rot-group")
SEED_SIGNS = 20240603
QUERY_BLOCKS = {"q-block": BLOCK_ROWS, "q-half": BLOCK_ROWS // 2}
PREPARATIONS = ("v-mean", "v-mid", "v-group", "v-tile", "q-mean", *QUERY_BLOCKS, "k-mean", "q-smooth", "q-smooth75",
                *ROTATIONS, *LAYOUTS)


def smoothing_factors(q, k, alpha):
    """SmoothQuant factors max|q|^a / max|k|^(1-a) per lane as powers of two, from exponents only."""
    _, q_exp = np.frexp(np.abs(q[:BLOCK_ROWS]).max(axis=0))
    _, k_exp = np.frexp(np.abs(k[:TILE_KEYS]).max(axis=0))
    live = (np.abs(q[:BLOCK_ROWS]).max(axis=0) > 0) & (np.abs(k[:TILE_KEYS]).max(axis=0) > 0)
    exponent = np.clip(np.floor(alpha * (q_exp - 1) - (1.0 - alpha) * (k_exp - 1) + 0.5), -8, 7)
    return np.where(live, 2.0**exponent, 1.0).astype(F32)


def hadamard(size, block):
    """Orthonormal block-diagonal Walsh-Hadamard matrix, Sylvester order, blocks of the given width."""
    unit = np.ones((1, 1))
    while unit.shape[0] < block:
        unit = np.block([[unit, unit], [unit, -unit]])
    return np.kron(np.eye(size // block), unit / np.sqrt(block))


def rotate(x, matrix):
    """Rotation in float64, rounded to BF16 as the quantizer input."""
    return bf16((x.astype(np.float64) @ matrix).astype(F32))


# BLOCK FIXED-POINT ROTATION
# Numerics, Rotation of Q and K: each row aligned to its largest exponent, exact integer
# butterflies, then one rounding to BF16 with the normalization as an exponent offset.
ALIGN_FRACTION_BITS = 7  # the largest lane's significand sits at bits [14:7]
ALIGN_MAGNITUDE_BITS = 15
ROTATION_SHIFT = {("q", 64): 3, ("k", 64): 3, ("q", 128): 3, ("k", 128): 4}


def rotate_fixed(x, kind):
    """Q or K rows of one head to rotated BF16, as the quantizer would see them."""
    tokens, d = x.shape
    bits = np.asarray(x, F32).view(np.uint32)
    sign = (bits >> 31).astype(np.int64)
    exponent = ((bits >> 23) & 0xFF).astype(np.int64)
    fraction = ((bits >> 16) & 0x7F).astype(np.int64)

    # zeros, subnormals and non-finite lanes enter as zero and take no part in the row exponent
    live = (exponent > 0) & (exponent < 255)
    exponent = np.where(live, exponent, 0)
    row_exponent = exponent.max(axis=1, keepdims=True)
    shift = np.minimum(row_exponent - exponent, 31)
    aligned = np.where(live, ((128 + fraction) << ALIGN_FRACTION_BITS) >> shift, 0)
    aligned = np.where(sign == 1, -aligned, aligned)

    # exact Sylvester-order transform; integer order does not matter
    unit = np.ones((1, 1), np.int64)
    while unit.shape[0] < d:
        unit = np.block([[unit, unit], [unit, -unit]])
    rotated = aligned @ unit
    assert np.abs(rotated).max() < 2 ** (ALIGN_MAGNITUDE_BITS + int(np.log2(d)))

    # round to nearest even on eight significant bits
    magnitude = np.abs(rotated)
    lead = np.zeros_like(magnitude)
    for bit in range(1, ALIGN_MAGNITUDE_BITS + 8):
        lead = np.where(magnitude >> bit != 0, bit, lead)
    drop = np.maximum(lead - 7, 0)
    kept = magnitude >> drop
    rest = magnitude - (kept << drop)
    half = np.where(drop > 0, np.int64(1) << np.maximum(drop - 1, 0), 0)
    round_up = (drop > 0) & ((rest > half) | ((rest == half) & ((kept & 1) == 1)))
    kept = np.where(drop > 0, kept + round_up, magnitude << (7 - np.minimum(lead, 7)))
    carry = kept == 256
    kept = np.where(carry, 128, kept)
    lead = lead + carry
    out_exponent = row_exponent + lead - 14 - ROTATION_SHIFT[(kind, d)]

    # an overflow gives +0, like an underflow, and would set the non-finite flag
    zero = (magnitude == 0) | (out_exponent < 1) | (out_exponent >= 255)
    out_bits = (((rotated < 0).astype(np.int64) << 15) | (np.clip(out_exponent, 0, 255) << 7) | (kept - 128))
    out_bits = np.where(zero, 0, out_bits).astype(np.uint32) << 16
    return out_bits.view(np.float32)


def tile_order(shape):
    """Token of every row when the grid is stored tile by tile, both levels T-major."""
    (t_n, h_n, w_n), (t_s, h_s, w_s) = GRID, shape
    tokens = np.arange(t_n * h_n * w_n).reshape(t_n // t_s, t_s, h_n // h_s, h_s, w_n // w_s, w_s)
    return tokens.transpose(0, 2, 4, 1, 3, 5).reshape(-1)


def prepare(q, k, v, prep, lane_group):
    """Applies the preparations to BF16 inputs; returns FP32 tensors and what must be given back."""
    back = {}
    for name, alpha in SMOOTH_ALPHA.items():
        if name in prep:
            factor = smoothing_factors(q, k, alpha)
            q = (q / factor).astype(F32)
            k = (k * factor).astype(F32)

    # rotations after the factors, so the factors see the unrotated lanes
    rotation = [name for name in ROTATIONS if name in prep]
    if rotation == ["rot-qk-fixed"]:
        q = rotate_fixed(q, "q")
        k = rotate_fixed(k, "k")
    elif rotation:
        d = q.shape[1]
        matrix = hadamard(d, lane_group if rotation[0] == "rot-group" else d)
        if rotation[0] == "rot-qk-signs":
            # one fixed sign per lane ahead of the Hadamard, as in the randomized form
            signs = np.random.default_rng(SEED_SIGNS + d).choice([-1.0, 1.0], d)
            matrix = signs[:, None] * matrix
        q = rotate(q, matrix)
        k = rotate(k, matrix)
        if not rotation[0].startswith("rot-qk"):
            v = rotate(v, matrix)
            back["rotation"] = matrix

    if "k-mean" in prep:
        k = (k - bf16(k[:TILE_KEYS].mean(axis=0, dtype=np.float64).astype(F32))).astype(F32)
    if "q-mean" in prep:
        back["q"] = bf16(q[:BLOCK_ROWS].mean(axis=0, dtype=np.float64).astype(F32))[None, :]
    for name, rows in QUERY_BLOCKS.items():
        if name in prep:
            tokens, d = q.shape
            means = q.reshape(tokens // rows, rows, d).mean(axis=1, dtype=np.float64).astype(F32)
            back["q"] = np.repeat(bf16(means), rows, axis=0)
    if "q" in back:
        q = (q - back["q"]).astype(F32)
    if "v-mean" in prep:
        back["v"] = bf16(v[:TILE_KEYS].mean(axis=0, dtype=np.float64).astype(F32))
    if "v-mid" in prep:
        first = v[:TILE_KEYS]
        back["v"] = bf16(((first.max(axis=0) + first.min(axis=0)) * F32(0.5)).astype(F32))
    if "v" in back:
        v = (v - back["v"]).astype(F32)
    return q, k, v, back


MIDDLE_LIMIT = F32(2.0**120)  # Numerics, V group middles, step 2


def value_middles(v, prep, key_group):
    """Per lane and key group vector taken from V and returned through the P code sums, or None."""
    tokens, d = v.shape
    if "v-group" in prep:
        grouped = v.T.reshape(d, tokens // key_group, key_group)
        high = grouped.max(axis=-1)
        low = grouped.min(axis=-1)
        # halves first, so that the sum cannot overflow
        middle = bf16(((high * F32(0.5)).astype(F32) + (low * F32(0.5)).astype(F32)).astype(F32))
        # a group at MIDDLE_LIMIT or more keeps no middle, so that PV cannot overflow with opposite signs
        large = np.maximum(np.abs(high), np.abs(low)) >= MIDDLE_LIMIT
        return np.where(large, F32(0.0), middle).astype(F32)
    if "v-tile" in prep:
        tiles = v.T.reshape(d, tokens // TILE_KEYS, TILE_KEYS).mean(axis=-1, dtype=np.float64).astype(F32)
        return np.repeat(bf16(tiles), TILE_KEYS // key_group, axis=1)
    return None


def quantized_attention(q, k, v, g, exact=(), prep=()):
    tokens, d = q.shape
    lane_group = min(g, d)
    key_group = min(g, TILE_KEYS)
    alpha = F32(F32(f32_from_bits(SOFTMAX_SCALE_BITS[d]) * f32_from_bits(LOG2E_BITS)) * F32(2**23))
    order = None
    for name, shape in LAYOUTS.items():
        if name in prep:
            order = tile_order(shape)
            q, k, v = q[order], k[order], v[order]
    q, k, v, back = prepare(q, k, v, prep, lane_group)

    qq, sq = quantize_groups(q, "q", lambda x: x.reshape(tokens, d // lane_group, lane_group), "q" in exact)
    kq, sk = quantize_groups(k, "k", lambda x: x.reshape(tokens, d // lane_group, lane_group), "k" in exact)
    # the mean taken from Q returns as a score bias per key, from the quantized K
    bias = None
    if "q" in back:
        bias = (back["q"] @ (kq * sk[..., None]).reshape(tokens, d).astype(F32).T).astype(F32)
    qq = qq.reshape(tokens, d)
    kq = kq.reshape(tokens, d)
    # V groups run along keys, one scale per lane and key group
    middle = value_middles(v, prep, key_group)
    if middle is not None:
        grouped = v.T.reshape(d, tokens // key_group, key_group)
        v = (grouped - middle[..., None]).reshape(d, tokens).T.astype(F32)
    vq, sv = quantize_groups(v, "v", lambda x: x.T.reshape(d, tokens // key_group, key_group), "v" in exact)
    vq = vq.reshape(d, tokens).T

    m = np.full(tokens, -np.inf, F32)
    l = np.zeros(tokens, F32)
    o = np.zeros((tokens, d), F32)
    for start in range(0, tokens, TILE_KEYS):
        keys = slice(start, start + TILE_KEYS)
        # scores
        terms = []
        for group in range(d // lane_group):
            lanes = slice(group * lane_group, (group + 1) * lane_group)
            n = (qq[:, lanes] @ kq[keys, lanes].T).astype(F32)
            terms.append((n * (sq[:, group, None] * sk[keys, group][None, :]).astype(F32)).astype(F32))
        s = pairwise_sum(np.stack(terms, axis=-1))
        if bias is not None:
            s = (s + bias[:, keys]).astype(F32)

        # online softmax
        m_new = np.maximum(m, s.max(axis=1))
        p = exp_approx((s - m_new[:, None]).astype(F32), alpha)
        r = np.where(m == m_new, F32(1.0), exp_approx((m - m_new).astype(F32), alpha)).astype(F32)
        lt = pairwise_sum(p)
        first = start == 0
        l = lt if first else ((l * r).astype(F32) + lt).astype(F32)

        # P and PV
        pq, sp = quantize_groups(p, "p", lambda x: x.reshape(tokens, TILE_KEYS // key_group, key_group),
                                 "p" in exact)
        pv = None
        for group in range(TILE_KEYS // key_group):
            group_keys = slice(start + group * key_group, start + (group + 1) * key_group)
            n = (pq[:, group, :] @ vq[group_keys, :]).astype(F32)
            scale = (sp[:, group, None] * sv[:, start // key_group + group][None, :]).astype(F32)
            term = (n * scale).astype(F32)
            if middle is not None:
                # the group middle returns through the sum of the P codes
                p_sum = (pq[:, group, :].sum(axis=-1) * sp[:, group]).astype(F32)
                term = (term + p_sum[:, None] * middle[None, :, start // key_group + group]).astype(F32)
            pv = term if pv is None else (pv + term).astype(F32)
        o = pv if first else ((o * r[:, None]).astype(F32) + pv).astype(F32)
        m = m_new

    out = (o * (F32(1.0) / l)[:, None]).astype(F32)
    if "v" in back:
        out = (out + back["v"]).astype(F32)
    if "rotation" in back:
        out = (out.astype(np.float64) @ back["rotation"].T).astype(F32)
    out = bf16(out)
    if order is not None:
        restored = np.empty_like(out)
        restored[order] = out
        out = restored
    return out


def reference_attention(q, k, v):
    d = q.shape[1]
    scores = (q @ k.T).astype(F32) * f32_from_bits(SOFTMAX_SCALE_BITS[d])
    scores -= scores.max(axis=1, keepdims=True)
    weights = np.exp(scores).astype(F32)
    weights /= weights.sum(axis=1, keepdims=True)
    return (weights @ v).astype(F32)


def relative_rms(out, ref):
    diff = out.astype(np.float64) - ref.astype(np.float64)
    return float(np.sqrt((diff**2).sum() / (ref.astype(np.float64) ** 2).sum()))


def local_attention_share(q, k):
    """Share of FP32 attention that falls within +-1 frame and +-4 tokens in H and W."""
    t_n, h_n, w_n = GRID
    coords = np.stack(np.meshgrid(np.arange(t_n), np.arange(h_n), np.arange(w_n), indexing="ij"), -1).reshape(-1, 3)
    d = q.shape[1]
    scores = (q @ k.T).astype(np.float64) * f32_from_bits(SOFTMAX_SCALE_BITS[d])
    weights = np.exp(scores - scores.max(axis=1, keepdims=True))
    weights /= weights.sum(axis=1, keepdims=True)
    near = np.all(np.abs(coords[:, None, :] - coords[None, :, :]) <= np.array([1, 4, 4]), axis=-1)
    return float((weights * near).sum() / weights.shape[0]), float(near.mean())


def breakdown():
    """Error with one tensor quantized at a time, video-like inputs at g = 32."""
    print(f"{'quantized':<11} {'d':>4} {'max %':>8} {'mean %':>8}")
    for d in (64, 128):
        rng = np.random.default_rng(SEED_GENERATOR + d)
        heads = [video_like_head(rng, d) for _ in range(HEADS)]
        references = [reference_attention(h["q"], h["k"], h["v"]) for h in heads]
        for quantized in ("none", "q", "k", "v", "p", "all"):
            exact = {"none": "qkvp", "all": ""}.get(quantized, "qkvp".replace(quantized, ""))
            errors = [relative_rms(quantized_attention(h["q"], h["k"], h["v"], 32, exact), ref)
                      for h, ref in zip(heads, references)]
            print(f"{quantized:<11} {d:>4} {100 * max(errors):8.2f} {100 * np.mean(errors):8.2f}")


CONFIGS = ((64, 32), (64, 64), (128, 32), (128, 64), (128, 128))
_heads = {}


def video_heads(d):
    """Video-like heads and their FP32 references, made once per process."""
    if d not in _heads:
        rng = np.random.default_rng(SEED_GENERATOR + d)
        heads = [video_like_head(rng, d) for _ in range(HEADS)]
        _heads[d] = (heads, [reference_attention(h["q"], h["k"], h["v"]) for h in heads])
    return _heads[d]


def parse_combination(combination):
    prep = tuple(combination.split("+")) if combination != "none" else ()
    unknown = set(prep) - set(PREPARATIONS)
    if unknown:
        raise SystemExit(f"unknown preparation {sorted(unknown)}; known: {', '.join(PREPARATIONS)}")
    for family in (ROTATIONS, LAYOUTS, ("q-mean", *QUERY_BLOCKS), ("v-mean", "v-mid"), ("v-group", "v-tile")):
        if len([name for name in prep if name in family]) > 1:
            raise SystemExit(f"{combination}: at most one of {', '.join(family)}")
    return prep


def head_errors(job):
    """Per-head errors of one combination on one configuration."""
    combination, d, g, exact = job
    heads, references = video_heads(d)
    prep = parse_combination(combination)
    return [relative_rms(quantized_attention(h["q"], h["k"], h["v"], g, exact, prep), ref)
            for h, ref in zip(heads, references)]


def run_jobs(jobs, workers):
    if workers <= 1:
        return [head_errors(job) for job in jobs]
    with ProcessPoolExecutor(max_workers=workers) as pool:
        return list(pool.map(head_errors, jobs))


def smoothing(combinations, exact, workers):
    """Error with each combination of preparations, video-like inputs; exact tensors stay FP32."""
    for combination in combinations:
        parse_combination(combination)
    print(f"{'preparation':<44}" + "".join(f" {f'{d}/{g} max':>11} {'mean':>5}" for d, g in CONFIGS))
    for combination in combinations:
        results = run_jobs([(combination, d, g, exact) for d, g in CONFIGS], workers)
        row = "".join(f" {100 * max(errors):11.2f} {100 * np.mean(errors):5.2f}" for errors in results)
        print(f"{combination:<44}{row}", flush=True)


def terms(combinations, workers):
    """Worst head with one tensor quantized at a time, per configuration."""
    print(f"{'preparation':<44} {'quantized':<9}" + "".join(f" {f'{d}/{g}':>7}" for d, g in CONFIGS))
    for combination in combinations:
        parse_combination(combination)
        for quantized in ("q", "k", "v", "p", "all"):
            exact = "" if quantized == "all" else "qkvp".replace(quantized, "")
            results = run_jobs([(combination, d, g, exact) for d, g in CONFIGS], workers)
            print(f"{combination:<44} {quantized:<9}" + "".join(f" {100 * max(e):7.2f}" for e in results),
                  flush=True)


def main():
    parser = argparse.ArgumentParser(
        description="NumPy pre-check of the Q4K8P8V4 scheme against FP32 attention."
    )
    parser.add_argument("--breakdown", action="store_true", help="quantize one tensor at a time instead")
    parser.add_argument("--smoothing", nargs="+", metavar="PREP",
                        help="combinations of preparations joined by '+', or 'none': "
                        + ", ".join(PREPARATIONS))
    parser.add_argument("--exact", default="", metavar="TENSORS",
                        help="with --smoothing, tensors left unquantized, for example 'qkp'")
    parser.add_argument("--terms", nargs="+", metavar="PREP",
                        help="worst head per configuration with one tensor quantized at a time")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes for --smoothing and --terms")
    args = parser.parse_args()
    started = time.time()
    tokens = int(np.prod(GRID))
    print(f"tokens {tokens} (grid {GRID[0]} x {GRID[1]} x {GRID[2]}), heads {HEADS}")
    if args.terms:
        terms(args.terms, args.jobs)
        print(f"run time {time.time() - started:.1f} s")
        return
    if args.smoothing:
        smoothing(args.smoothing, args.exact, args.jobs)
        print(f"run time {time.time() - started:.1f} s")
        return
    if args.breakdown:
        breakdown()
        print(f"run time {time.time() - started:.1f} s")
        return
    print(f"{'inputs':<11} {'d':>4} {'g':>4} {'max %':>8} {'mean %':>8}")
    for inputs, seed, make in (("video-like", SEED_GENERATOR, video_like_head), ("gaussian", SEED_GAUSSIAN, gaussian_head)):
        for d in (64, 128):
            rng = np.random.default_rng(seed + d)
            heads = [make(rng, d) for _ in range(HEADS)]
            references = [reference_attention(h["q"], h["k"], h["v"]) for h in heads]
            for g in (32, 64, 128):
                errors = [relative_rms(quantized_attention(h["q"], h["k"], h["v"], g), ref)
                          for h, ref in zip(heads, references)]
                print(f"{inputs:<11} {d:>4} {g:>4} {100 * max(errors):8.2f} {100 * np.mean(errors):8.2f}")
            if inputs == "video-like":
                share, window = local_attention_share(heads[0]["q"], heads[0]["k"])
                print(f"{'':<11} {d:>4} head 0: {100 * share:.1f}% of attention within a window of "
                      f"{100 * window:.1f}% of the tokens")
    print(f"run time {time.time() - started:.1f} s")


if __name__ == "__main__":
    main()
