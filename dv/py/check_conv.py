#!/usr/bin/env python3
# =============================================================================
# check_conv.py
# NumPy recomputation of every layer of a chunk
# =============================================================================
#
# Reads one or more dump directories; a directory that is not itself a dump is searched
# for dumps below it. Files of a dump directory:
#
#   model.bin           model image, 1,312 bytes as in DRAM
#   weights.bin         weight image, weight_bytes bytes from weight_addr
#   samples.npy         uint16 [n, 1], the chunk's samples
#   meta.txt            "<key> <value>" lines, of which "mad_floor", "median", "mad" and
#                       "saturations" are used
#   layer<L>_in.npy     int8 [T_in, cin], input of layer L
#   layer<L>_dwacc.npy  int32 [T_in, cin], depthwise sums (DWPW layers)
#   layer<L>_dwout.npy  int8 [T_in, cin], depthwise output feeding the pointwise part
#   layer<L>_acc.npy    int32 [T_out, cout], array sums of the model
#   layer<L>_res.npy    int8 [T_out, cout], residual operand (residual layers)
#   layer<L>_out.npy    int8 [T_out, cout], output of a hidden layer
#   logits.npy          int16 [frames, 5], logits of the final layer
#   sums.txt            optional, array sums taken from the sum stream by the testbench,
#                       one line per vector: "<layer> <group> <t> <lane 0> ... <lane A-1>"
#                       in signed decimal; lane c of group g is output channel g * A + c,
#                       and lanes at or above cout are ignored
#   chunk.txt           optional, testbench lines; sums.txt is compared only with "status 0"
#
# The chunk is recomputed here from the samples, model.bin and weights.bin alone, without
# the C++ model: normalization, depthwise and array convolutions, requantization,
# activation and residual. Each stage is compared with the model's dump and the array
# sums also with sums.txt. Every comparison counts as one check.

import argparse
import pathlib
import sys

import numpy as np

MODEL_LAYER_OFFSET = 32
PARAM_TABLE_OFFSET = 2048
PARAM_DW_OFFSET = 2304
PARAM_DW_W_OFFSET = 4352
ACT_RELU = 1
ACT_TABLE = 2

FIELDS = {
    "op": (0, 2),
    "act": (2, 2),
    "residual": (4, 1),
    "kernel": (5, 4),
    "stride": (9, 3),
    "dilation": (12, 4),
    "pad": (16, 8),
    "cin": (24, 9),
    "cout": (33, 9),
    "dw_kernel": (42, 4),
    "dw_dilation": (46, 4),
    "dw_pad": (50, 8),
    "in_base": (58, 20),
    "out_base": (78, 20),
    "res_base": (98, 20),
    "param_off": (138, 32),
    "tile_off": (170, 32),
}


# -----------------------------------------------------------------------------
# Image parsing
# -----------------------------------------------------------------------------
def parse_model(data):
    layers = data[4]
    array_dim = data[5]
    input_scale = int.from_bytes(data[6:8], "little")
    records = []
    for index in range(layers):
        word = int.from_bytes(data[MODEL_LAYER_OFFSET + 32 * index:MODEL_LAYER_OFFSET + 32 * index + 32],
                              "little")
        records.append({name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in FIELDS.items()})
    return array_dim, input_scale, records


def weight_matrix(weights, rec, a):
    """Weights W[j, i, o] gathered from the tiles."""
    dwpw = rec["op"] == 1
    k = 1 if dwpw else rec["kernel"]
    dilation = 1 if dwpw else rec["dilation"]
    cin, cout = rec["cin"], rec["cout"]
    out_groups = -(-cout // a)
    if cin >= a:
        channel_groups = -(-cin // a)
        row_groups = k * channel_groups
    elif dilation == 1:
        per_group = a // cin
        row_groups = -(-k // per_group)
    else:
        row_groups = k
    count = out_groups * row_groups
    tiles = np.frombuffer(weights, dtype=np.int8, count=count * a * a, offset=rec["tile_off"])
    tiles = tiles.reshape(out_groups, row_groups, a, a)

    w = np.zeros((k, cin, out_groups * a), dtype=np.int64)
    for j in range(k):
        for i in range(cin):
            if cin >= a:
                group, row = j * channel_groups + i // a, i % a
            elif dilation == 1:
                group, row = j // per_group, (j % per_group) * cin + i
            else:
                group, row = j, i
            w[j, i, :] = tiles[:, group, row, :].reshape(-1)
    return w[:, :, :cout]


def channel_params(weights, offset, count):
    """Bias, multiplier and shift arrays of `count` channels."""
    raw = np.frombuffer(weights, dtype=np.uint8, count=8 * count, offset=offset).reshape(count, 8)
    bias = raw[:, 0:4].copy().view("<i4").reshape(-1).astype(np.int64)
    mult = raw[:, 4:6].copy().view("<u2").reshape(-1).astype(np.int64)
    shift = raw[:, 6].astype(np.int64)
    return bias, mult, shift


def activation_table(weights, rec):
    start = rec["param_off"] + PARAM_TABLE_OFFSET
    return np.frombuffer(weights, dtype=np.int8, count=256, offset=start).astype(np.int64)


def depthwise_weights(weights, rec):
    start = rec["param_off"] + PARAM_DW_W_OFFSET
    block = np.frombuffer(weights, dtype=np.int8, count=16 * rec["cin"], offset=start)
    return block.reshape(rec["cin"], 16)[:, :rec["dw_kernel"]].astype(np.int64)


# -----------------------------------------------------------------------------
# Numeric rules
# -----------------------------------------------------------------------------
def rhaz(p, k):
    half = np.where(k > 0, np.left_shift(np.int64(1), np.maximum(k - 1, 0)), 0)
    return np.where(p >= 0, (p + half) >> k, -((-p + half) >> k))


def requant(acc, bias, mult, shift):
    return rhaz((acc + bias) * mult, shift)


def normalize(x, input_scale, mad_floor):
    x = x.astype(np.int64)
    rank = (len(x) - 1) >> 1
    median = int(np.sort(x)[rank])
    mad = int(np.sort(np.abs(x - median))[rank])
    scale = (input_scale * ((1 << 24) // max(mad, mad_floor, 1))) >> 16
    q = rhaz((x - median) * scale, np.int64(16))
    y = np.clip(q, -128, 127)
    return y, median, mad, int(np.count_nonzero(y != q))


# -----------------------------------------------------------------------------
# Convolutions
# -----------------------------------------------------------------------------
def convolve(x, w, stride, dilation, pad):
    t_in = x.shape[0]
    t_out = -(-t_in // stride)
    acc = np.zeros((t_out, w.shape[2]), dtype=np.int64)
    steps = np.arange(t_out) * stride
    for j in range(w.shape[0]):
        source = steps + j * dilation - pad
        valid = (source >= 0) & (source < t_in)
        taps = np.zeros((t_out, x.shape[1]), dtype=np.int64)
        taps[valid] = x[source[valid]]
        acc += taps @ w[j]
    return acc


def depthwise(x, w, dilation, pad):
    t_in = x.shape[0]
    acc = np.zeros(x.shape, dtype=np.int64)
    for j in range(w.shape[1]):
        source = np.arange(t_in) + j * dilation - pad
        valid = (source >= 0) & (source < t_in)
        taps = np.zeros(x.shape, dtype=np.int64)
        taps[valid] = x[source[valid]]
        acc += taps * w[:, j]
    return acc


def read_rtl_sums(path, array_dim):
    sums = {}
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        layer, group, t = int(fields[0]), int(fields[1]), int(fields[2])
        lanes = [int(v) for v in fields[3:3 + array_dim]]
        sums.setdefault(layer, []).append((t, group, lanes))
    return sums


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def compare(name, expected, observed, results):
    if expected.shape != observed.shape:
        print(f"FAIL {name}: shape {observed.shape}, expected {expected.shape}")
        results[1] += 1
        return
    wrong = np.argwhere(expected != observed)
    if len(wrong) == 0:
        results[0] += 1
        return
    results[1] += 1
    print(f"FAIL {name}: {len(wrong)} values differ")
    for t, o in wrong[:8]:
        print(f"  t {t} channel {o}: expected {expected[t, o]}, observed {observed[t, o]}")


def compare_value(name, expected, observed, results):
    if expected == observed:
        results[0] += 1
    else:
        results[1] += 1
        print(f"FAIL {name}: expected {expected}, observed {observed}")


def check_rtl(name, expected, vectors, array_dim, results):
    observed = np.full(expected.shape, np.iinfo(np.int64).min, dtype=np.int64)
    cout = expected.shape[1]
    for t, group, lanes in vectors:
        for lane, value in enumerate(lanes):
            channel = group * array_dim + lane
            if channel < cout and 0 <= t < expected.shape[0]:
                observed[t, channel] = value
    missing = np.argwhere(observed == np.iinfo(np.int64).min)
    if len(missing) > 0:
        t, o = missing[0]
        print(f"FAIL {name}: {len(missing)} sums not on the sum stream, first t {t} channel {o}")
        results[1] += 1
        return
    compare(name, expected, observed, results)


def read_meta(path):
    meta = {}
    if path.exists():
        for line in path.read_text().split("\n"):
            fields = line.split()
            if len(fields) == 2:
                meta[fields[0]] = fields[1]
    return meta


def load(directory, name):
    return np.load(directory / name).astype(np.int64)


def check_dump(directory, results):
    model = (directory / "model.bin").read_bytes()
    weights = (directory / "weights.bin").read_bytes()
    array_dim, input_scale, records = parse_model(model)
    meta = read_meta(directory / "meta.txt")
    # Sums of a chunk that failed on the bus are not compared
    rtl_path = directory / "sums.txt"
    status = read_meta(directory / "chunk.txt").get("status", "0")
    rtl = read_rtl_sums(rtl_path, array_dim) if rtl_path.exists() and status == "0" else {}

    # Normalization
    samples = np.load(directory / "samples.npy").reshape(-1)
    y, median, mad, saturations = normalize(samples, input_scale, int(meta.get("mad_floor", "1")))
    compare_value(f"{directory.name} median", median, int(meta.get("median", "-1")), results)
    compare_value(f"{directory.name} MAD", mad, int(meta.get("mad", "-1")), results)
    compare_value(f"{directory.name} saturations", saturations, int(meta.get("saturations", "-1")), results)

    regions = {}
    x = y.reshape(-1, 1)
    for index, rec in enumerate(records):
        where = f"{directory.name} layer {index}"
        final = index + 1 == len(records)
        if index > 0:
            x = regions.get(rec["in_base"])
            if x is None or x.shape[1] != rec["cin"]:
                x = load(directory, f"layer{index}_in.npy")
        compare(where + " input", x, load(directory, f"layer{index}_in.npy"), results)

        # Depthwise part
        if rec["op"] == 1:
            dw_w = depthwise_weights(weights, rec)
            dacc = depthwise(x, dw_w, rec["dw_dilation"], rec["dw_pad"])
            compare(where + " depthwise sums", dacc, load(directory, f"layer{index}_dwacc.npy"), results)
            bias, mult, shift = channel_params(weights, rec["param_off"] + PARAM_DW_OFFSET, rec["cin"])
            x = np.clip(requant(dacc, bias, mult, shift), -128, 127)
            compare(where + " depthwise output", x, load(directory, f"layer{index}_dwout.npy"), results)
            stride, dilation, pad = 1, 1, 0
        else:
            stride, dilation, pad = rec["stride"], rec["dilation"], rec["pad"]

        # Array sums
        w = weight_matrix(weights, rec, array_dim)
        acc = convolve(x, w, stride, dilation, pad)
        acc = ((acc + (1 << 31)) % (1 << 32)) - (1 << 31)
        compare(where + " sums", acc, load(directory, f"layer{index}_acc.npy"), results)
        if index in rtl:
            check_rtl(where + " RTL sums", acc, rtl[index], array_dim, results)

        # Post-processing
        bias, mult, shift = channel_params(weights, rec["param_off"], rec["cout"])
        q = requant(acc, bias, mult, shift)
        if final:
            logits = np.clip(q[:, :5], -32768, 32767)
            compare(where + " logits", logits, load(directory, "logits.npy"), results)
            break
        out = np.clip(q, -128, 127)
        if rec["act"] == ACT_RELU:
            out = np.maximum(out, 0)
        elif rec["act"] == ACT_TABLE:
            out = activation_table(weights, rec)[out + 128]
        if rec["residual"]:
            r = regions.get(rec["res_base"])
            if r is None or r.shape != out.shape:
                r = load(directory, f"layer{index}_res.npy")
            out = np.clip(out + r, -128, 127)
        compare(where + " output", out, load(directory, f"layer{index}_out.npy"), results)
        regions[rec["out_base"]] = out


def main():
    parser = argparse.ArgumentParser(description="Recompute every layer convolution of model dumps.")
    parser.add_argument("dirs", nargs="+", type=pathlib.Path)
    args = parser.parse_args()

    directories = []
    for path in args.dirs:
        if (path / "model.bin").exists():
            directories.append(path)
        else:
            directories.extend(sorted(p.parent for p in path.rglob("model.bin")))

    results = [0, 0]
    for directory in directories:
        check_dump(directory, results)
    if not directories:
        print("no dump directories found")
        results[1] += 1
    print(f"{results[0]} passed, {results[1]} failed")
    return 1 if results[1] else 0


if __name__ == "__main__":
    sys.exit(main())
