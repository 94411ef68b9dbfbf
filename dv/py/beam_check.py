#!/usr/bin/env python3
# =============================================================================
# beam_check.py
# Double-precision prefix beam search against decoded bases
# =============================================================================
#
# Reads one or more dump directories; a directory that is not itself a dump is searched
# for dumps below it. Files of a dump directory:
#
#   logits.npy      int16 [frames, 5], Q5.10 logits of the final layer
#   meta.txt        "<key> <value>" lines of the model: "beam", and "kind" (the builder kind
#                   of the network) when the network was made by cgn_net_build
#   chunk.txt       "<key> <value>" lines of the testbench: "beam", "status" and "bases",
#                   the bases read back from the result area; chunks with a status other
#                   than 0 are skipped
#   bases.txt       bases predicted by the C++ model, used when chunk.txt is absent, so a
#                   dump of model_selftest --dump is checked as it stands
#
# The reference is a textbook CTC prefix beam search in float64 on softmax(logits / 1024)
# with the chunk's width. The share of equal chunks is printed for every builder kind seen
# and for the peaked chunks (every frame has one class of probability 0.9 or more).
#
# Gated groups must reach 98 percent each. By default these are the peaked chunks and the
# chunks of kinds 5 and 6, whose outputs resemble a trained network. The random-weight
# kinds 0 to 4 give near-uniform outputs on which the Q5.13 search and the float64 search
# often settle on different prefixes of nearly equal probability, so they are reported
# and not gated. --all gates on all chunks as one group, --gate-kinds sets the kinds.

import argparse
import math
import multiprocessing
import pathlib
import sys

import numpy as np

REQUIRED_SHARE = 0.98
MAX_BEAM = 32
BASES = "-ACGT"
DEFAULT_GATE_KINDS = "5,6"


def log_add(a, b):
    if a == -math.inf:
        return b
    if b == -math.inf:
        return a
    high, low = (a, b) if a > b else (b, a)
    return high + math.log1p(math.exp(low - high))


def prefix_beam_search(logits, width):
    """CTC prefix beam search; returns the best prefix as a string."""
    z = logits.astype(np.float64) / 1024.0
    z -= z.max(axis=1, keepdims=True)
    logp = z - np.log(np.exp(z).sum(axis=1, keepdims=True))

    beams = {(): (0.0, -math.inf)}
    for frame in logp.tolist():
        following = {}

        def extend(prefix, blank, nonblank):
            old_blank, old_nonblank = following.get(prefix, (-math.inf, -math.inf))
            following[prefix] = (log_add(old_blank, blank), log_add(old_nonblank, nonblank))

        for prefix, (blank, nonblank) in beams.items():
            total = log_add(blank, nonblank)
            extend(prefix, total + frame[0], -math.inf)
            last = prefix[-1] if prefix else 0
            if last:
                extend(prefix, -math.inf, nonblank + frame[last])
            for c in range(1, 5):
                if c == last:
                    extend(prefix + (c,), -math.inf, blank + frame[c])
                else:
                    extend(prefix + (c,), -math.inf, total + frame[c])

        ranked = sorted(following.items(), key=lambda item: log_add(*item[1]), reverse=True)
        beams = dict(ranked[:width])

    best = max(beams.items(), key=lambda item: log_add(*item[1]))[0]
    return "".join(BASES[c] for c in best)


def is_peaked(logits):
    z = logits.astype(np.float64) / 1024.0
    z -= z.max(axis=1, keepdims=True)
    p = np.exp(z) / np.exp(z).sum(axis=1, keepdims=True)
    return bool(np.all(p.max(axis=1) >= 0.9))


def read_meta(path):
    meta = {}
    for line in path.read_text().split("\n"):
        fields = line.split()
        if fields:
            meta[fields[0]] = fields[1] if len(fields) > 1 else ""
    return meta


def check_chunk(directory):
    """Returns None for a skipped chunk, else a result dictionary."""
    logits = np.load(directory / "logits.npy")
    meta = read_meta(directory / "meta.txt")
    chunk_path = directory / "chunk.txt"
    if chunk_path.exists():
        chunk = read_meta(chunk_path)
        if chunk.get("status", "0") != "0":
            return None
        meta.update(chunk)
        source = chunk_path.name
        observed = chunk.get("bases", "")
    else:
        source = "bases.txt"
        observed = (directory / "bases.txt").read_text().strip()
    beam = int(meta.get("beam", "8"))
    width = 1 if beam == 0 else min(beam, MAX_BEAM)
    expected = prefix_beam_search(logits, width)
    return {
        "directory": directory,
        "kind": int(meta["kind"]) if "kind" in meta else None,
        "peaked": len(logits) > 0 and is_peaked(logits),
        "width": width,
        "expected": expected,
        "observed": observed,
        "source": source,
    }


def share_text(equal, total):
    percent = 100.0 * equal / total if total else 0.0
    return f"{equal} of {total} equal ({percent:.1f} percent)"


def main():
    parser = argparse.ArgumentParser(description="Compare decoded bases with a float64 prefix beam search.")
    parser.add_argument("dirs", nargs="+", type=pathlib.Path)
    parser.add_argument("--all", action="store_true", help="gate on all chunks as one group")
    parser.add_argument("--gate-kinds", default=DEFAULT_GATE_KINDS,
                        help="comma-separated builder kinds gated one by one (default %(default)s)")
    parser.add_argument("--jobs", type=int, default=0, help="worker processes (default: all CPUs)")
    args = parser.parse_args()
    gate_kinds = sorted({int(k) for k in args.gate_kinds.split(",") if k.strip()})

    directories = []
    for path in args.dirs:
        if (path / "logits.npy").exists():
            directories.append(path)
        else:
            directories.extend(sorted(p.parent for p in path.rglob("logits.npy")))

    jobs = args.jobs if args.jobs > 0 else multiprocessing.cpu_count()
    if jobs > 1 and len(directories) > 1:
        with multiprocessing.Pool(jobs) as pool:
            results = pool.map(check_chunk, directories, chunksize=1)
    else:
        results = [check_chunk(d) for d in directories]
    results = [r for r in results if r is not None]
    for result in results:
        result["equal"] = result["observed"] == result["expected"]

    # Groups: every kind seen, chunks without a kind, peaked chunks, all chunks
    groups = {}
    for result in results:
        kind = result["kind"]
        key = f"kind {kind}" if kind is not None else "kind unknown"
        groups.setdefault(key, []).append(result)
    if not args.all:
        for kind in gate_kinds:
            groups.setdefault(f"kind {kind}", [])
    kind_keys = sorted(groups, key=lambda key: (key == "kind unknown", len(key), key))
    groups["peaked"] = [r for r in results if r["peaked"]]
    groups["all"] = results

    if args.all:
        gated = ["all"]
        print("gate: all chunks as one group")
    else:
        gated = ["peaked"] + [f"kind {k}" for k in gate_kinds]
        listed = ", ".join(str(k) for k in gate_kinds) or "none"
        print(f"gate: peaked chunks and chunks of kinds {listed}, each group on its own")
        print("not gated: other kinds and chunks without a kind, reported only")
    print(f"required share: {100.0 * REQUIRED_SHARE:.0f} percent of a group's chunks equal")

    for result in results:
        if result["equal"]:
            continue
        kind = result["kind"] if result["kind"] is not None else "unknown"
        label = "peaked" if result["peaked"] else "not peaked"
        expected = result["expected"]
        observed = result["observed"]
        print(f"MISS {result['directory']} (kind {kind}, {label}) width {result['width']}: "
              f"float64 {len(expected)} bases, {result['source']} {len(observed)} bases")
        first = next((i for i, (e, o) in enumerate(zip(expected, observed)) if e != o),
                     min(len(expected), len(observed)))
        print(f"  first difference at base {first}: float64 '{expected[first:first + 24]}', "
              f"decoded '{observed[first:first + 24]}'")

    passed = 0
    failed = 0
    for key in kind_keys + ["peaked", "all"]:
        members = groups.get(key, [])
        equal = sum(1 for r in members if r["equal"])
        widths = sorted({r["width"] for r in members})
        width_text = ""
        if key in kind_keys and len(widths) > 1:
            parts = []
            for width in widths:
                at_width = [r for r in members if r["width"] == width]
                parts.append(f"W{width} {sum(1 for r in at_width if r['equal'])}/{len(at_width)}")
            width_text = "  [" + " ".join(parts) + "]"
        verdict = "reported"
        if key in gated and not members:
            verdict = "gated, no chunks, not counted"
        elif key in gated:
            ok = equal / len(members) >= REQUIRED_SHARE
            verdict = "gated, pass" if ok else "gated, FAIL"
            passed += int(ok)
            failed += int(not ok)
        print(f"{key + ':':14s} {share_text(equal, len(members)):32s} {verdict}{width_text}")

    if passed + failed == 0:
        print("no chunks in any gated group")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
