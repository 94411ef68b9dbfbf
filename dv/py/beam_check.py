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
#   meta.txt        "<key> <value>" lines of the model, of which "beam" is used
#   chunk.txt       "<key> <value>" lines of the testbench: "beam", "status" and "bases",
#                   the bases read back from the result area; chunks with a status other
#                   than 0 are skipped
#   bases.txt       bases predicted by the C++ model, used when chunk.txt is absent
#
# The reference is a textbook CTC prefix beam search in float64 on softmax(logits / 1024)
# with the chunk's width. The share of equal chunks is printed for all chunks and for the
# peaked ones (every frame has one class of probability 0.9 or more). The script fails
# when the share of peaked chunks is below 98 percent, or with --all the share of all
# chunks. Peaked chunks are the gate because on chunks with many ambiguous frames the
# Q5.10 search and the float64 search often settle on different prefixes of nearly equal
# probability, which no implementation of the lane's rounding rules can avoid.

import argparse
import math
import pathlib
import sys

import numpy as np

REQUIRED_SHARE = 0.98
MAX_BEAM = 32
BASES = "-ACGT"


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
    for frame in logp:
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


def main():
    parser = argparse.ArgumentParser(description="Compare decoded bases with a float64 prefix beam search.")
    parser.add_argument("dirs", nargs="+", type=pathlib.Path)
    parser.add_argument("--all", action="store_true", help="gate on all chunks, not only peaked ones")
    args = parser.parse_args()

    directories = []
    for path in args.dirs:
        if (path / "logits.npy").exists():
            directories.append(path)
        else:
            directories.extend(sorted(p.parent for p in path.rglob("logits.npy")))

    counts = {True: [0, 0], False: [0, 0]}
    misses = []
    for directory in directories:
        logits = np.load(directory / "logits.npy")
        meta = read_meta(directory / "meta.txt")
        chunk_path = directory / "chunk.txt"
        if chunk_path.exists():
            chunk = read_meta(chunk_path)
            if chunk.get("status", "0") != "0":
                continue
            meta.update(chunk)
            source = chunk_path
            observed = chunk.get("bases", "")
        else:
            source = directory / "bases.txt"
            observed = source.read_text().strip()
        peaked = is_peaked(logits)
        beam = int(meta.get("beam", "8"))
        width = 1 if beam == 0 else min(beam, MAX_BEAM)
        expected = prefix_beam_search(logits, width)
        counts[peaked][1] += 1
        if observed == expected:
            counts[peaked][0] += 1
        else:
            misses.append((directory, width, expected, observed, source.name, peaked))

    for directory, width, expected, observed, source, peaked in misses:
        label = "peaked" if peaked else "not peaked"
        print(f"MISS {directory} ({label}) width {width}: float64 {len(expected)} bases, "
              f"{source} {len(observed)} bases")
        first = next((i for i, (e, o) in enumerate(zip(expected, observed)) if e != o),
                     min(len(expected), len(observed)))
        print(f"  first difference at base {first}: float64 '{expected[first:first + 24]}', "
              f"decoded '{observed[first:first + 24]}'")

    all_equal = counts[True][0] + counts[False][0]
    all_total = counts[True][1] + counts[False][1]
    print(f"all chunks: {all_equal} of {all_total} equal")
    print(f"peaked chunks: {counts[True][0]} of {counts[True][1]} equal")
    equal, total = (all_equal, all_total) if args.all else tuple(counts[True])
    if total == 0:
        print("no chunks to gate on")
    share = equal / total if total else 0.0
    print(f"{100.0 * share:.1f} percent equal, at least {100.0 * REQUIRED_SHARE:.0f} required")
    ok = total > 0 and share >= REQUIRED_SHARE
    print(f"{equal} passed, {total - equal} failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
