#!/usr/bin/env python3

import argparse
import pathlib
import struct
import subprocess
import sys

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper

TARGET = 0.03
GROUPS = (32, 64, 128)
HEAD_DIMS = (64, 128)
# Model schemes: the built one, judged against the target, and the plain one for comparison
SCHEMES = (("built", "rot-qk + v-group"), ("plain", "plain"))


# BF16 HELPERS
def to_bf16(values):
    """Round FP32 to BF16 bit patterns, nearest even."""
    bits = np.asarray(values, dtype=np.float32).view(np.uint32).astype(np.uint64)
    rounded = (bits + 0x7FFF + ((bits >> 16) & 1)) >> 16
    return rounded.astype(np.uint16)


def from_bf16(bits):
    return (bits.astype(np.uint32) << 16).view(np.float32)


# REFERENCE
def attention_session():
    """FP32 attention: MatMul, scale, Softmax, MatMul over [head, token, d]."""
    q = helper.make_tensor_value_info("q", TensorProto.FLOAT, ["h", "lq", "d"])
    k = helper.make_tensor_value_info("k", TensorProto.FLOAT, ["h", "lk", "d"])
    v = helper.make_tensor_value_info("v", TensorProto.FLOAT, ["h", "lk", "d"])
    scale = helper.make_tensor_value_info("scale", TensorProto.FLOAT, [])
    out = helper.make_tensor_value_info("out", TensorProto.FLOAT, ["h", "lq", "d"])
    nodes = [
        helper.make_node("Transpose", ["k"], ["kt"], perm=[0, 2, 1]),
        helper.make_node("MatMul", ["q", "kt"], ["scores"]),
        helper.make_node("Mul", ["scores", "scale"], ["scaled"]),
        helper.make_node("Softmax", ["scaled"], ["p"], axis=-1),
        helper.make_node("MatMul", ["p", "v"], ["out"]),
    ]
    graph = helper.make_graph(nodes, "attention", [q, k, v, scale], [out])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 17)])
    onnx.checker.check_model(model)
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 2
    return onnxruntime.InferenceSession(model.SerializeToString(), options,
                                        providers=["CPUExecutionProvider"])


def reference(session, q, k, v):
    d = q.shape[-1]
    feeds = {"q": from_bf16(q), "k": from_bf16(k), "v": from_bf16(v),
             "scale": np.array(1.0 / np.sqrt(d), dtype=np.float32)}
    return session.run(["out"], feeds)[0]


def start_model(cli, work, q, k, v, group, scheme):
    """Starts one model run in a folder of its own and returns a function that waits for its output."""
    heads, lq, d = q.shape
    lk = k.shape[1]
    work = work / scheme
    work.mkdir(parents=True, exist_ok=True)
    paths = [work / f"{name}.bin" for name in ("q", "k", "v", "out")]
    for path, tensor in zip(paths, (q, k, v)):
        tensor.astype("<u2").tofile(path)
    process = subprocess.Popen([str(cli.resolve()), "job", str(heads), str(d), str(group), str(lq), str(lk),
                                "0", *map(str, paths), scheme],
                               stdout=subprocess.PIPE, stderr=subprocess.PIPE)

    def finish():
        _, error = process.communicate()
        if process.returncode != 0:
            raise RuntimeError(f"cit_cli {scheme} d={d} g={group} failed: {error.decode().strip()}")
        return from_bf16(np.fromfile(paths[3], dtype="<u2").reshape(heads, lq, d))

    return finish


def per_head_error(seen, expected):
    difference = (seen.astype(np.float64) - expected.astype(np.float64)).reshape(seen.shape[0], -1)
    norm = expected.astype(np.float64).reshape(expected.shape[0], -1)
    return np.linalg.norm(difference, axis=1) / np.linalg.norm(norm, axis=1)


# INPUT GENERATORS
# The kernel is cut at three sigma. Each head draws the shared field, the V
# field, and then noise, gain and offset for Q, K and V in that order.
GRID = (4, 16, 24)
HEADS = 8
FIELD_SIGMA = (1.0, 2.0, 2.0)
FIELD_SHARE = 0.8
OFFSET_SIGMA = {"q": 0.5, "k": 1.0, "v": 0.5}
GAIN_LOG_SIGMA = 0.5
SEED_VIDEO = 20240601
SEED_GAUSSIAN = 20240602


def reflect_index(index, length):
    """Edges reflected with the edge sample repeated (... 1 0 | 0 1 2 ...)."""
    while index < 0 or index >= length:
        index = -index - 1 if index < 0 else 2 * length - 1 - index
    return index


def gaussian_kernel(length, sigma):
    radius = int(np.ceil(3 * sigma))
    offsets = np.arange(-radius, radius + 1)
    taps = np.exp(-0.5 * (offsets / sigma) ** 2)
    taps /= taps.sum()
    kernel = np.zeros((length, length))
    for position in range(length):
        for offset, tap in zip(offsets, taps):
            kernel[position, reflect_index(position + offset, length)] += tap
    return kernel


def smooth_field(rng, channels):
    field = rng.standard_normal(GRID + (channels,))
    for axis, (length, sigma) in enumerate(zip(GRID, FIELD_SIGMA)):
        smoothed = np.tensordot(gaussian_kernel(length, sigma), field, axes=(1, axis))
        field = np.moveaxis(smoothed, 0, axis)
    field /= field.std(axis=(0, 1, 2), keepdims=True)
    return field.reshape(-1, channels)


def video_head(rng, d):
    shared = smooth_field(rng, d)
    own = smooth_field(rng, d)
    tokens = shared.shape[0]
    result = []
    for name, field in (("q", shared), ("k", shared), ("v", own)):
        noise = rng.standard_normal((tokens, d))
        gain = np.exp(GAIN_LOG_SIGMA * rng.standard_normal(d))
        offset = OFFSET_SIGMA[name] * rng.standard_normal(d)
        mixed = np.sqrt(FIELD_SHARE) * field + np.sqrt(1.0 - FIELD_SHARE) * noise
        result.append(to_bf16((gain * (mixed + offset)).astype(np.float32)))
    return result


def gaussian_head(rng, d):
    tokens = int(np.prod(GRID))
    return [to_bf16(rng.standard_normal((tokens, d)).astype(np.float32)) for _ in range(3)]


def inputs(kind, d, heads=HEADS):
    """Q, K and V as [head, token, d] BF16 bit patterns."""
    rng = np.random.default_rng((SEED_VIDEO if kind == "video" else SEED_GAUSSIAN) + d)
    make = video_head if kind == "video" else gaussian_head
    per_head = [make(rng, d) for _ in range(heads)]
    return tuple(np.stack([head[index] for head in per_head]) for index in range(3))


def write_case(path, heads, d, group, q, k, v):
    with open(path, "wb") as stream:
        stream.write(struct.pack("<5I", heads, d, group, q.shape[1], k.shape[1]))
        for tensor in (q, k, v):
            stream.write(tensor.astype("<u2").tobytes())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cli", type=pathlib.Path)
    parser.add_argument("--work", type=pathlib.Path, default=pathlib.Path("error_bound"))
    parser.add_argument("--write-case", type=pathlib.Path,
                        help="write heads 0 and 1 of the d = 64 video-like inputs for the top-level test")
    args = parser.parse_args()

    if args.write_case:
        q, k, v = inputs("video", 64, heads=2)
        write_case(args.write_case, 2, 64, 32, q, k, v)
        return 0

    session = attention_session()
    misses = []
    tokens = int(np.prod(GRID))
    print(f"tokens {tokens} (grid {GRID[0]} x {GRID[1]} x {GRID[2]}), {HEADS} heads, target {100 * TARGET:.0f}%"
          f" on the {SCHEMES[0][1]} scheme")
    print(f"{'inputs':9} {'d':>4} {'g':>4} {'scheme':17} {'max %':>7} {'mean %':>7}  per head (%)")
    for kind in ("video", "gaussian"):
        for d in HEAD_DIMS:
            q, k, v = inputs(kind, d)
            expected = reference(session, q, k, v)
            for group in GROUPS:
                # Both schemes run at once
                runs = [start_model(args.cli, args.work, q, k, v, group, scheme) for scheme, _ in SCHEMES]
                for (scheme, name), finish in zip(SCHEMES, runs):
                    seen = finish()
                    errors = per_head_error(seen, expected)
                    text = " ".join(f"{100 * e:.2f}" for e in errors)
                    print(f"{kind:9} {d:4} {group:4} {name:17} {100 * errors.max():7.2f} "
                          f"{100 * errors.mean():7.2f}  {text}")
                    if kind == "video" and scheme == SCHEMES[0][0] and errors.max() > TARGET:
                        misses.append((d, group, errors.max()))
    for d, group, worst in misses:
        print(f"MISS: video-like d={d} g={group}: worst head {100 * worst:.2f}% above {100 * TARGET:.0f}%")
    print("error bound: " + ("target missed" if misses else "every head within the target"))
    # A miss exits with 3 so that callers can tell it from a crash
    return 3 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
