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
# The reference is a CTC prefix beam search in float64 on softmax(logits / 1024) with the
# chunk's width. A logit of -32768 is log zero (probability 0), because the lane widens it
# to its own log zero. Candidates are offered and ranked in the decoder's order, so exact
# ties between scores resolve as in the lane: survivors in rank order, each giving its
# same-prefix candidate and then its extensions by A, C, G and T, an extension that spells
# a survivor's prefix folded into that survivor's same-prefix candidate, and a candidate
# placed below every earlier one of equal score.
#
# Every chunk that reached a lane (status 0) counts, and all of them form the one gated
# group, which must reach 98 percent. The shares of every builder kind and of the peaked
# chunks (every frame has one class of probability 0.9 or more) are printed as well. Each
# miss is printed with its margin, the float64 CTC log-probability of the float64 best
# prefix minus that of the decoded prefix, both summed over every alignment.

import argparse
import math
import multiprocessing
import pathlib
import sys

import numpy as np

REQUIRED_SHARE = 0.98
MAX_BEAM = 32
BASES = "-ACGT"
LOG_ZERO_LOGIT = -32768


def log_add(a, b):
    if a == -math.inf:
        return b
    if b == -math.inf:
        return a
    high, low = (a, b) if a > b else (b, a)
    return high + math.log1p(math.exp(low - high))


def log_softmax(logits):
    z = logits.astype(np.float64) / 1024.0
    zero = logits == LOG_ZERO_LOGIT
    z[zero] = -np.inf
    # Five log zeros give five equal classes, as the lane's y = -13,185 for every class does
    z[np.all(zero, axis=1)] = 0.0
    z -= z.max(axis=1, keepdims=True)
    return z - np.log(np.exp(z).sum(axis=1, keepdims=True))


# -----------------------------------------------------------------------------
# Prefix beam search
# -----------------------------------------------------------------------------
class Prefixes:
    """Prefix tree, each prefix an integer node, 0 being the empty prefix."""

    def __init__(self):
        self.parent = [0]
        self.last = [0]
        self.child = {}

    def extend(self, node, base):
        key = (node, base)
        found = self.child.get(key)
        if found is None:
            found = len(self.parent)
            self.child[key] = found
            self.parent.append(node)
            self.last.append(base)
        return found

    def text(self, node):
        bases = []
        while node:
            bases.append(BASES[self.last[node]])
            node = self.parent[node]
        return "".join(reversed(bases))


def prefix_beam_search(logp, width):
    """Returns the best prefix of a CTC prefix beam search as a string."""
    tree = Prefixes()
    # Survivors in rank order as (node, pb, pnb, score)
    survivors = [(0, 0.0, -math.inf, 0.0)]
    for y in logp.tolist():
        rank = {survivor[0]: i for i, survivor in enumerate(survivors)}
        candidates = []
        for node, pb, pnb, score in survivors:
            last = tree.last[node]

            # Same prefix, taking in the extension of its parent prefix when that survives
            same_pb = score + y[0]
            same_pnb = pnb + y[last] if last else -math.inf
            parent = tree.parent[node]
            if last and parent in rank:
                _, parent_pb, _, parent_score = survivors[rank[parent]]
                taken = (parent_pb if last == tree.last[parent] else parent_score) + y[last]
                same_pnb = log_add(same_pnb, taken)
            candidates.append((node, same_pb, same_pnb))

            # Extensions, except those already taken in by a survivor
            for base in range(1, 5):
                grown = tree.extend(node, base)
                if grown in rank:
                    continue
                candidates.append((grown, -math.inf, (pb if base == last else score) + y[base]))

        # A stable sort keeps a candidate below the earlier ones of equal score
        ranked = []
        for node, pb, pnb in candidates:
            score = log_add(pb, pnb)
            if score != -math.inf:
                ranked.append((node, pb, pnb, score))
        ranked.sort(key=lambda survivor: survivor[3], reverse=True)
        survivors = ranked[:width]

    return tree.text(survivors[0][0])


def ctc_log_probability(logp, text):
    """Float64 log-probability of a base string over every CTC alignment."""
    labels = [BASES.index(b) for b in text]
    extended = np.zeros(2 * len(labels) + 1, dtype=np.int64)
    extended[1::2] = labels
    count = len(extended)
    if len(logp) == 0:
        return 0.0 if not labels else -math.inf
    # A label may skip the blank before it when it differs from the label two back
    skip = np.zeros(count, dtype=bool)
    skip[3::2] = extended[3::2] != extended[1:-2:2]
    alpha = np.full(count, -np.inf)
    alpha[0] = logp[0][0]
    if count > 1:
        alpha[1] = logp[0][extended[1]]
    for frame in logp[1:]:
        shifted1 = np.concatenate(([-np.inf], alpha[:-1]))
        shifted2 = np.where(skip, np.concatenate(([-np.inf, -np.inf], alpha[:-2])), -np.inf)
        alpha = np.logaddexp(np.logaddexp(alpha, shifted1), shifted2) + frame[extended]
    tail = alpha[-2:] if count > 1 else alpha[-1:]
    return float(np.logaddexp.reduce(tail))


def is_peaked(logp):
    return bool(np.all(np.exp(logp).max(axis=1) >= 0.9))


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
    logp = log_softmax(logits)
    expected = prefix_beam_search(logp, width)
    margin = 0.0
    if observed != expected:
        margin = ctc_log_probability(logp, expected) - ctc_log_probability(logp, observed)
    return {
        "directory": directory,
        "kind": int(meta["kind"]) if "kind" in meta else None,
        "peaked": len(logits) > 0 and is_peaked(logp),
        "width": width,
        "expected": expected,
        "observed": observed,
        "source": source,
        "margin": margin,
    }


def share_text(equal, total):
    percent = 100.0 * equal / total if total else 0.0
    return f"{equal} of {total} equal ({percent:.1f} percent)"


def main():
    parser = argparse.ArgumentParser(description="Compare decoded bases with a float64 prefix beam search.")
    parser.add_argument("dirs", nargs="+", type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=0, help="worker processes (default: all CPUs)")
    args = parser.parse_args()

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
    kind_keys = sorted(groups, key=lambda key: (key == "kind unknown", len(key), key))
    groups["peaked"] = [r for r in results if r["peaked"]]
    groups["all"] = results

    gated = ["all"]
    print("gate: every chunk that reached a lane, as one group; kinds and peaked chunks reported")
    print(f"required share: {100.0 * REQUIRED_SHARE:.0f} percent of the chunks equal")

    for result in results:
        if result["equal"]:
            continue
        kind = result["kind"] if result["kind"] is not None else "unknown"
        label = "peaked" if result["peaked"] else "not peaked"
        expected = result["expected"]
        observed = result["observed"]
        print(f"MISS {result['directory']} (kind {kind}, {label}) width {result['width']}: "
              f"float64 {len(expected)} bases, {result['source']} {len(observed)} bases, "
              f"margin {result['margin']:.4g} nats")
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
            verdict = "gated, no chunks, FAIL"
            failed += 1
        elif key in gated:
            ok = equal / len(members) >= REQUIRED_SHARE
            verdict = "gated, pass" if ok else "gated, FAIL"
            passed += int(ok)
            failed += int(not ok)
        print(f"{key + ':':14s} {share_text(equal, len(members)):32s} {verdict}{width_text}")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
