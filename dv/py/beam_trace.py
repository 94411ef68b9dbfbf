#!/usr/bin/env python3
# =============================================================================
# beam_trace.py
# Frame-by-frame trace of fixed-point against float64 search
# =============================================================================

import argparse
import decimal
import math
import multiprocessing
import pathlib
import sys

import numpy as np

import beam_check
import lane_check

WIDE_ZERO = -(1 << 62)
WIDE_TOP = 1 << 62


# -----------------------------------------------------------------------------
# Arithmetic variants
# -----------------------------------------------------------------------------
class FloatNumbers:
    """Float64 search state, log-probabilities from one of three sources."""

    zero = -math.inf

    def __init__(self, logits, source, renormalize=False):
        self.renormalize = renormalize
        exact = beam_check.log_softmax(logits)
        if source == "exact":
            self.logp = exact.tolist()
        elif source == "q13":
            self.logp = [[-math.inf if v == lane_check.LZ else v / 8192.0 for v in lane_check.log_softmax(f)]
                         for f in logits]
        elif source == "lz13":
            # Exact values, but with log zero wherever the Q5.13 log-softmax gives LZ13
            self.logp = []
            for frame, row in zip(logits, exact.tolist()):
                q = lane_check.log_softmax(frame)
                self.logp.append([-math.inf if q[c] == lane_check.LZ else row[c] for c in range(5)])
        else:
            raise ValueError(source)

    def add(self, a, y):
        return a + y

    def log_add(self, a, b):
        return beam_check.log_add(a, b)

    def renorm(self, v, best):
        # Left absolute as in beam_check.py, because rounding of the offsets can reorder near-ties
        return v - best if self.renormalize else v

    def nats(self, v):
        return v

    def key(self, v):
        return v


class DecimalNumbers:
    """Search in 60 decimal digits, scores equal to 40 places being ties.

    Float64 rounding can order two candidates of equal real score either way, so ties are
    taken at 40 places and keep their offer order.
    """

    context = decimal.Context(prec=60)
    zero = decimal.Decimal("-Infinity")
    places = decimal.Decimal("1e-40")

    def __init__(self, logits):
        self.logp = []
        for frame in logits:
            with decimal.localcontext(self.context):
                zero = [int(v) == beam_check.LOG_ZERO_LOGIT for v in frame]
                z = [self.zero if dead else decimal.Decimal(int(v)) / 1024 for v, dead in zip(frame, zero)]
                if all(zero):
                    z = [decimal.Decimal(0)] * 5
                top = max(z)
                total = sum((v - top).exp() for v in z if v != self.zero)
                norm = top + total.ln()
                self.logp.append([self.zero if v == self.zero else v - norm for v in z])

    def add(self, a, y):
        if a == self.zero or y == self.zero:
            return self.zero
        with decimal.localcontext(self.context):
            return a + y

    def log_add(self, a, b):
        high, low = (a, b) if a >= b else (b, a)
        if low == self.zero:
            return high
        with decimal.localcontext(self.context):
            return high + (1 + (low - high).exp()).ln()

    def renorm(self, v, best):
        if v == self.zero:
            return v
        with decimal.localcontext(self.context):
            return v - best

    def nats(self, v):
        return -math.inf if v == self.zero else float(v)

    def key(self, v):
        return v if v == self.zero else v.quantize(self.places, context=self.context)


class FixedNumbers:
    """Search state of Decoder Lanes Specification, section 2, with each approximation switchable."""

    def __init__(self, logits, source="q13", table=True, saturate=True, fraction=16):
        self.scale = 1 << fraction
        self.zero = lane_check.SCORE_LZ if saturate else WIDE_ZERO
        self.top = lane_check.SCORE_TOP if saturate else WIDE_TOP
        self.table = table
        self.logp = []
        for frame in logits:
            if source == "q13":
                q = lane_check.log_softmax(frame)
                self.logp.append([None if v == lane_check.LZ else 8 * v for v in q])
            else:
                # Rounded float64 log-probabilities, log zero only for a logit of -32768
                row = beam_check.log_softmax(np.array([frame]))[0]
                self.logp.append([None if v == -math.inf else int(round(self.scale * v)) for v in row])

    def sat(self, v):
        return self.zero if v < self.zero else self.top if v > self.top else v

    def add(self, a, y):
        if a == self.zero or y is None:
            return self.zero
        return self.sat(a + y)

    def log_add(self, a, b):
        high, low = (a, b) if a >= b else (b, a)
        if low == self.zero:
            return high
        d = high - low
        if not self.table:
            return self.sat(high + int(round(self.scale * math.log1p(math.exp(-d / self.scale)))))
        if d >= lane_check.SCORE_LOG_ADD_SPAN:
            return high
        i, r = divmod(d, 2048)
        step = lane_check.SCORE_TABLE[i] - lane_check.SCORE_TABLE[i + 1]
        return self.sat(high + lane_check.SCORE_TABLE[i] - ((step * r + 1024) // 2048))

    def renorm(self, v, best):
        return self.zero if v == self.zero else self.sat(v - best)

    def nats(self, v):
        return -math.inf if v == self.zero else v / self.scale

    def key(self, v):
        return v


# -----------------------------------------------------------------------------
# Prefix beam search with a record of every frame
# -----------------------------------------------------------------------------
class Tree(beam_check.Prefixes):
    def __init__(self):
        super().__init__()
        self.hasher = lane_check.Hash(48)
        self.hash = [self.hasher.initial]

    def extend(self, node, base):
        before = len(self.parent)
        found = super().extend(node, base)
        if found == before:
            self.hash.append(self.hasher.extend(self.hash[node], base))
        return found


def search(numbers, width, tree, ties="below"):
    """Returns a list per frame of (survivors, candidates), both as (node, pb, pnb, score) tuples.

    Candidates are listed in offer order. Folding is by prefix, which equals folding by hash
    while no two live prefixes share a hash; collisions are counted in tree.collisions.
    """
    zero = numbers.zero
    survivors = [(0, 0, zero, 0)]
    frames = []
    tree.collisions = 0
    for y in numbers.logp:
        rank = {s[0]: i for i, s in enumerate(survivors)}
        candidates = []
        for node, pb, pnb, score in survivors:
            last = tree.last[node]

            # Same prefix and fold
            same_pb = numbers.add(score, y[0])
            same_pnb = numbers.add(pnb, y[last]) if last else zero
            parent = tree.parent[node]
            if last and parent in rank:
                _, parent_pb, _, parent_score = survivors[rank[parent]]
                taken = numbers.add(parent_pb if last == tree.last[parent] else parent_score, y[last])
                same_pnb = numbers.log_add(same_pnb, taken)
            candidates.append((node, same_pb, same_pnb))

            # Extensions
            for base in range(1, 5):
                grown = tree.extend(node, base)
                if grown in rank:
                    continue
                candidates.append((grown, zero, numbers.add(pb if base == last else score, y[base])))

        scored = []
        for node, pb, pnb in candidates:
            scored.append((node, pb, pnb, numbers.log_add(pb, pnb)))
        live = [c for c in scored if c[3] != zero]
        hashes = {}
        for c in live:
            other = hashes.setdefault(tree.hash[c[0]], c[0])
            if other != c[0]:
                tree.collisions += 1

        if ties == "below":
            ranked = sorted(live, key=lambda c: numbers.key(c[3]), reverse=True)
        else:
            # Equal scores in reverse offer order, to show how much the tie order decides
            ranked = sorted(reversed(live), key=lambda c: numbers.key(c[3]), reverse=True)
        kept = ranked[:width]
        best = kept[0][3]
        survivors = [(n, numbers.renorm(pb, best), numbers.renorm(pnb, best), numbers.renorm(s, best))
                     for n, pb, pnb, s in kept]
        frames.append((survivors, scored, best))
    return frames


def ancestors(tree, node):
    found = {node}
    while node:
        node = tree.parent[node]
        found.add(node)
    return found


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def tail(tree, node, count=8, reference=None):
    """Prefix as its length, the bases it shares with the reference and the rest."""
    text = tree.text(node)
    if reference is None:
        return ("..." if len(text) > count else "") + text[-count:] + f" ({len(text)})"
    shared = 0
    while shared < min(len(text), len(reference)) and text[shared] == reference[shared]:
        shared += 1
    rest = text[shared:]
    if len(rest) > count:
        rest = "..." + rest[-count:]
    return f"({len(text)}) ref[:{shared}]+{rest}"


def show_frame(f, logits, fixed, floating):
    print(f"frame {f}: logits {list(int(v) for v in logits[f])}")
    print("  y Q5.13 (nats) " + " ".join("LZ" if v is None else f"{v / 65536:.4f}" for v in fixed.logp[f]))
    print("  y float64      " + " ".join(f"{v:.4f}" for v in floating.logp[f]))


def candidate_table(tree, f, runs, marks, reference):
    """Candidates of frame f in both searches, aligned by prefix, best float64 first."""
    rows = {}
    for label, numbers, frames in runs:
        survivors, scored, best = frames[f]
        kept = {s[0]: i for i, s in enumerate(survivors)}
        for node, pb, pnb, score in scored:
            row = rows.setdefault(node, {})
            value = numbers.nats(score) - numbers.nats(best) if score != numbers.zero else -math.inf
            row[label] = (value, kept.get(node))
    order = sorted(rows, key=lambda n: -rows[n].get(runs[0][0], (-math.inf, None))[0])
    labels = [r[0] for r in runs]
    print("  " + f"{'prefix':32s}" + "".join(f"{lab + ' score':>18s}{'rank':>5s}" for lab in labels) + "  note")
    for node in order:
        row = rows[node]
        cells = ""
        for lab in labels:
            value, rank = row.get(lab, (None, None))
            digits = 6 if lab == "fixed" else 13
            text = "-" if value is None else ("LZ" if value == -math.inf else f"{value:.{digits}f}")
            cells += f"{text:>18s}{('' if rank is None else str(rank)):>5s}"
        print(f"  {tail(tree, node, 14, reference):32s}{cells}  {marks.get(node, '')}")


# -----------------------------------------------------------------------------
# Survey of every dumped chunk
# -----------------------------------------------------------------------------
def read_chunk(directory):
    logits = np.load(directory / "logits.npy")
    meta = beam_check.read_meta(directory / "meta.txt")
    chunk = directory / "chunk.txt"
    if chunk.exists():
        meta.update(beam_check.read_meta(chunk))
        observed = meta.get("bases", "")
    else:
        observed = (directory / "bases.txt").read_text().strip()
    beam = int(meta.get("beam", "8"))
    width = 1 if beam == 0 else min(beam, beam_check.MAX_BEAM)
    return logits, meta, width, observed


def survey_chunk(directory):
    logits, meta, width, observed = read_chunk(directory)
    if meta.get("status", "0") != "0":
        return None
    tree = Tree()
    texts = {"lane": observed}
    for label, numbers in (("fixed", FixedNumbers(logits)),
                           ("float64", FloatNumbers(logits, "exact")),
                           ("float64 renormalized", FloatNumbers(logits, "exact", True)),
                           ("60 digits", DecimalNumbers(logits))):
        frames = search(numbers, width, tree)
        texts[label] = tree.text(frames[-1][0][0][0])
    exact_logp = beam_check.log_softmax(logits)
    scores = {label: beam_check.ctc_log_probability(exact_logp, text) for label, text in texts.items()}
    return directory, texts, scores


def survey(directories, jobs):
    with multiprocessing.Pool(jobs) as pool:
        results = [r for r in pool.map(survey_chunk, directories, chunksize=1) if r is not None]
    labels = ["fixed", "float64", "float64 renormalized", "60 digits"]
    print("log P of each search's bases relative to the lane's, where any differs")
    print(f"{'chunk':52s}" + "".join(f"{label:>22s}" for label in labels[1:]))
    for directory, texts, scores in results:
        if any(texts[label] != texts["lane"] for label in labels):
            cells = ""
            for label in labels[1:]:
                cell = "same" if texts[label] == texts["lane"] else f"{scores[label] - scores['lane']:+.4g}"
                cells += f"{cell:>22s}"
            print(f"{str(directory):52s}{cells}")
    print(f"{len(results)} chunks")
    for label in labels:
        equal = sum(1 for _, texts, _ in results if texts[label] == texts["lane"])
        print(f"  lane equals {label:22s} {equal:5d} ({100.0 * equal / len(results):.2f} percent)")
    for first, second in (("float64", "float64 renormalized"), ("float64", "60 digits")):
        equal = sum(1 for _, texts, _ in results if texts[first] == texts[second])
        print(f"  {first} equals {second:22s} {equal:5d}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Trace the fixed-point and float64 searches of one chunk.")
    parser.add_argument("path", type=pathlib.Path, help="chunk dump, or with --survey a folder of dumps")
    parser.add_argument("--survey", action="store_true",
                        help="compare the lane's bases with four searches on every dump below path")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--frame", type=int, default=None, help="print the candidates of this frame as well")
    parser.add_argument("--floor", type=float, default=30.0,
                        help="leave survivors this many nats below the best out of the comparison")
    parser.add_argument("--variants", action="store_true", help="decode with one rule changed at a time")
    args = parser.parse_args()
    if args.survey:
        return survey(sorted(p.parent for p in args.path.rglob("logits.npy")), args.jobs)

    logits, meta, width, observed = read_chunk(args.path)
    exact_logp = beam_check.log_softmax(logits)

    # Both searches on one prefix tree
    tree = Tree()
    fixed = FixedNumbers(logits)
    floating = FloatNumbers(logits, "exact")
    fixed_frames = search(fixed, width, tree)
    collisions = tree.collisions
    float_frames = search(floating, width, tree)
    decoded = fixed_frames[-1][0][0][0]
    expected = float_frames[-1][0][0][0]
    decoded_text = tree.text(decoded)
    expected_text = tree.text(expected)
    print(f"{args.path}: {len(logits)} frames, width {width}, hash collisions {collisions}")
    print(f"  fixed-point search equals decoded bases: {decoded_text == observed}")
    print(f"  float64 search equals beam_check.py: "
          f"{expected_text == beam_check.prefix_beam_search(exact_logp, width)}")
    margin = (beam_check.ctc_log_probability(exact_logp, expected_text)
              - beam_check.ctc_log_probability(exact_logp, decoded_text))
    print(f"  margin {margin:.6g} nats")

    # First frame where the survivor sets differ, and where either winner's line is lost
    first_any = None
    first_lost = None
    expected_line = ancestors(tree, expected)
    decoded_line = ancestors(tree, decoded)
    for f, ((fs, _, _), (gs, _, _)) in enumerate(zip(fixed_frames, float_frames)):
        fixed_set = {s[0] for s in fs if fixed.nats(s[3]) - fixed.nats(fs[0][3]) > -args.floor}
        float_set = {s[0] for s in gs if floating.nats(s[3]) - floating.nats(gs[0][3]) > -args.floor}
        if first_any is None and fixed_set != float_set:
            first_any = f
        lost_expected = (float_set & expected_line) - fixed_set
        lost_decoded = (fixed_set & decoded_line) - float_set
        if first_lost is None and (lost_expected or lost_decoded):
            first_lost = f
            lost = [(node, "float64 keeps", "fixed point does not") for node in sorted(lost_expected)]
            lost += [(node, "fixed point keeps", "float64 does not") for node in sorted(lost_decoded)]
    if first_any is None:
        print("  survivor sets equal at every frame")
    else:
        print(f"  survivor sets (within {args.floor:g} nats of the best) first differ at frame {first_any}")
    if first_lost is not None:
        print(f"  first frame where a survivor on either winner's line is kept by one search only: {first_lost}")
        for node, kept, dropped in lost:
            print(f"    {kept} {tail(tree, node, 14, expected_text)}, {dropped}")

    marks = {}
    for node in expected_line:
        marks[node] = "float64 line"
    for node in decoded_line:
        marks[node] = marks.get(node, "") + (" and " if node in marks else "") + "fixed line"
    for f in sorted({v for v in (first_lost, args.frame) if v is not None}):
        show_frame(f, logits, fixed, floating)
        candidate_table(tree, f, [("float64", floating, float_frames), ("fixed", fixed, fixed_frames)], marks,
                        expected_text)

    if args.variants:
        variants = [
            ("float64, as beam_check.py", FloatNumbers(logits, "exact"), "below"),
            ("float64, renormalized every frame", FloatNumbers(logits, "exact", True), "below"),
            ("float64, equal scores above", FloatNumbers(logits, "exact"), "above"),
            ("float64, Q5.13 log-probabilities", FloatNumbers(logits, "q13"), "below"),
            ("float64, log zero where Q5.13 saturates", FloatNumbers(logits, "lz13"), "below"),
            ("60 digits, equal scores in offer order", DecimalNumbers(logits), "below"),
            ("fixed, as specified", FixedNumbers(logits), "below"),
            ("fixed, equal scores above", FixedNumbers(logits), "above"),
            ("fixed, rounded float64 log-probabilities", FixedNumbers(logits, "float"), "below"),
            ("fixed, rounded exact log-add", FixedNumbers(logits, table=False), "below"),
            ("fixed, no saturation", FixedNumbers(logits, saturate=False), "below"),
            ("fixed, all three above", FixedNumbers(logits, "float", False, False), "below"),
            ("fixed, all three above, 40 fraction bits", FixedNumbers(logits, "float", False, False, 40), "below"),
        ]
        print("variants (one search each):")
        for label, numbers, ties in variants:
            for w in (width, 2 * width, beam_check.MAX_BEAM):
                frames = search(numbers, w, tree, ties)
                text = tree.text(frames[-1][0][0][0])
                score = beam_check.ctc_log_probability(exact_logp, text)
                same = "decoded" if text == decoded_text else "float64" if text == expected_text else "other"
                print(f"  {label:64s} W{w:<3d} {len(text):4d} bases, log P {score:.6f}, {same}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
