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
# Classification of misses
# -----------------------------------------------------------------------------
# The lane's search (fixed point) and the float64 search of beam_check.py run on one set of
# survivors, each candidate carrying both values. At every frame the candidates are ranked
# three ways:
#
#   lane   by Q5.16 score, equal scores in offer order (Decoder Lanes Specification, 3.6)
#   float  by float64 score, equal scores in offer order (beam_check.py)
#   tie    by Q5.16 score, equal Q5.16 scores by float64 score, then offer order
#
# The tie ranking keeps every decision of the lane that its fixed-point scores make and
# changes only the order within groups of equal Q5.16 score (and with it the offer order of
# later frames and rank 0 of the last frame). A frame where the tie ranking keeps another
# set than the float64 ranking is an arithmetic frame: there the Q5.16 values themselves,
# or a discard at LZ (section 3.5), differ from float64. Each miss gets one class:
#
#   (c) the lane's bases differ from the search of the specification (lane_check.py, with
#       hashes and queue merges): a decoder fault;
#   (a) the tie search ends on the float64 bases and every group that it reorders lies
#       within one Q5.16 step in float64: ordering the lane's equal scores otherwise, and
#       nothing else, gives the float64 result, so the miss comes from the order of equal
#       scores that section 3.6 fixes; arithmetic frames that do not change the bases are
#       listed with it;
#   (b) the tie search ends elsewhere, or a reordered group spans a Q5.16 step or more in
#       float64: the Q5.16 values of sections 2.2 to 2.4 (the Q5.13 log-softmax, the
#       interpolated log-add, saturation) order candidates otherwise than float64, and the
#       tie search with one approximation removed at a time tells which;
#   (?) none of these reproduces the float64 bases, or the searches here do not reproduce
#       the lane or beam_check.py: trace the chunk by hand.
#
# The population and the gate are those of beam_check.py, which this code only reads.
LANE, FLOAT, TIE = "lane", "float", "tie"


def hybrid_search(fixed, floating, width, tree, rule_of, resume=None):
    """Search whose survivors follow rule_of(frame) in (LANE, FLOAT, TIE).

    Returns one record per frame: (kept, candidates, survivors), kept being a dictionary
    of the ranked node lists under every rule, candidates a dictionary node -> (fixed
    score, float64 score, offer index). Survivors keep renormalized Q5.16 values (section
    3.7) and absolute float64 values (as beam_check.py). With resume = (k, record) of an
    earlier search of the same numbers, frames before k are taken from that record.
    """
    X, Y = fixed, floating
    survivors = [(0, (0, X.zero, 0), (0.0, Y.zero, 0.0))]
    frames = []
    start = 0
    if resume is not None and resume[0] > 0:
        start, earlier = resume
        frames = list(earlier[:start])
        survivors = frames[-1][2]
    for f, (yx, yf) in enumerate(zip(X.logp, Y.logp)):
        if f < start:
            continue
        rank = {s[0]: i for i, s in enumerate(survivors)}
        candidates = []
        for node, (xpb, xpnb, xs), (fpb, fpnb, fs) in survivors:
            last = tree.last[node]
            x_pb = X.add(xs, yx[0])
            f_pb = Y.add(fs, yf[0])
            x_pnb = X.add(xpnb, yx[last]) if last else X.zero
            f_pnb = Y.add(fpnb, yf[last]) if last else Y.zero
            parent = tree.parent[node]
            if last and parent in rank:
                _, (ppb, _, ps), (qpb, _, qs) = survivors[rank[parent]]
                repeat = last == tree.last[parent]
                x_pnb = X.log_add(x_pnb, X.add(ppb if repeat else ps, yx[last]))
                f_pnb = Y.log_add(f_pnb, Y.add(qpb if repeat else qs, yf[last]))
            candidates.append((node, (x_pb, x_pnb), (f_pb, f_pnb)))
            for base in range(1, 5):
                grown = tree.extend(node, base)
                if grown in rank:
                    continue
                candidates.append((grown, (X.zero, X.add(xpb if base == last else xs, yx[base])),
                                   (Y.zero, Y.add(fpb if base == last else fs, yf[base]))))
        scored = []
        for index, (node, (x_pb, x_pnb), (f_pb, f_pnb)) in enumerate(candidates):
            scored.append((node, (x_pb, x_pnb, X.log_add(x_pb, x_pnb)), (f_pb, f_pnb, Y.log_add(f_pb, f_pnb)), index))
        fixed_live = [c for c in scored if c[1][2] != X.zero]
        float_live = [c for c in scored if c[2][2] != Y.zero]
        ranked = {
            LANE: sorted(fixed_live, key=lambda c: c[1][2], reverse=True)[:width],
            FLOAT: sorted(float_live, key=lambda c: c[2][2], reverse=True)[:width],
            TIE: sorted(fixed_live, key=lambda c: (c[1][2], c[2][2]), reverse=True)[:width],
        }
        kept = ranked[rule_of(f)]
        best = max(c[1][2] for c in kept if c[1][2] != X.zero) if any(c[1][2] != X.zero for c in kept) else 0
        survivors = [(node, tuple(X.renorm(v, best) for v in xv), fv) for node, xv, fv, _ in kept]
        frames.append(({rule: [c[0] for c in r] for rule, r in ranked.items()},
                       {c[0]: (c[1][2], c[2][2], c[3]) for c in scored}, survivors))
    return frames


def final_text(tree, frames, rule):
    return tree.text(frames[-1][0][rule][0])


def tie_group(frames, f, fixed, width):
    """Equal Q5.16 scores at place W of the lane ranking: (members, places, score)."""
    kept, candidates, _ = frames[f]
    lane = kept[LANE]
    if len(lane) < width:
        return None
    edge = candidates[lane[-1]][0]
    members = sum(1 for x, _, _ in candidates.values() if x == edge)
    above = sum(1 for x, _, _ in candidates.values() if x != fixed.zero and x > edge)
    return members, width - above, edge


def arithmetic_pairs(frames, f, fixed):
    """Candidates that float64 keeps and the tie ranking drops, and the reverse."""
    kept, candidates, _ = frames[f]
    tie, flt = set(kept[TIE]), set(kept[FLOAT])
    return sorted(flt - tie, key=lambda n: candidates[n][2]), sorted(tie - flt, key=lambda n: candidates[n][2])


def spec_bases(logits, width):
    path, _ = lane_check.decode(logits, width, lane_check.Hash(48))
    return "".join(beam_check.BASES[c] for c in path if c)


def classify_chunk(directory):
    """Returns (class, reason, margin, details) for one chunk."""
    logits, meta, width, observed = read_chunk(directory)
    exact_logp = beam_check.log_softmax(logits)
    expected = beam_check.prefix_beam_search(exact_logp, width)
    margin = 0.0
    if expected != observed:
        margin = (beam_check.ctc_log_probability(exact_logp, expected)
                  - beam_check.ctc_log_probability(exact_logp, observed))
    details = [f"{directory}: {len(logits)} frames, width {width}, margin {margin:.6g} nats"]

    # (c): the lane against the search of the specification, with hashes and merges
    spec = spec_bases(logits, width)
    if spec != observed:
        first = next((i for i, (a, b) in enumerate(zip(spec, observed)) if a != b), min(len(spec), len(observed)))
        return "c", (f"lane bases differ from the search of the specification (lane_check.py) at base {first}: "
                     f"{len(spec)} bases expected, {len(observed)} observed"), margin, details

    tree = Tree()
    fixed = FixedNumbers(logits)
    floating = FloatNumbers(logits, "exact")
    frames = len(logits)

    def run(rule_of, numbers=fixed, resume=None):
        return hybrid_search(numbers, floating, width, tree, rule_of, resume)

    lane = run(lambda f: LANE)
    flt = run(lambda f: FLOAT)
    tie = run(lambda f: TIE)
    checks = (final_text(tree, lane, LANE) == observed, final_text(tree, flt, FLOAT) == expected)
    details.append(f"lane-rule search equals the lane's bases: {checks[0]}; float-rule search equals "
                   f"beam_check.py: {checks[1]}")
    if not all(checks):
        return "?", "the searches of this script do not reproduce the lane or beam_check.py", margin, details

    def differs(record, f, a, b):
        return set(record[f][0][a]) != set(record[f][0][b])

    def group_text(record, f):
        group = tie_group(record, f, fixed, width)
        if group is None:
            return "queue not full"
        members, places, edge = group
        return f"{members} candidates of equal Q5.16 score {edge / 65536:+.6f} nats for {places} of {width} places"

    def spread_text(record, f):
        group = tie_group(record, f, fixed, width)
        if group is None:
            return ""
        candidates = record[f][1]
        values = [v for x, v, _ in candidates.values() if x == group[2] and v != floating.zero]
        lane_kept = set(record[f][0][LANE])
        tie_kept = set(record[f][0][TIE])
        swapped = sum(1 for n in tie_kept - lane_kept if candidates[n][0] == group[2])
        if not values:
            return ""
        return (f", float64 {max(values) - min(values):.3g} nats apart, {swapped} of the lane's places go to "
                f"other members in float64 order")

    def arithmetic_text(record, f):
        kept_float, kept_tie = arithmetic_pairs(record, f, fixed)
        candidates = record[f][1]
        best_f = max(candidates[n][1] for n in record[f][0][FLOAT])
        discarded = [n for n in kept_float if candidates[n][0] == fixed.zero]
        swapped = len(kept_float) - len(discarded)
        below = [best_f - candidates[n][1] for n in discarded]
        text = f"frame {f}: "
        if discarded:
            text += (f"{len(discarded)} candidates at LZ in the lane (discarded, 3.5) that float64 keeps "
                     f"{min(below):.1f} to {max(below):.1f} nats below its best")
        if swapped or kept_tie:
            text += f"{'; ' if discarded else ''}{swapped} live candidates ordered otherwise across place {width}"
        return text, swapped or kept_tie

    arith = [f for f in range(frames) if differs(tie, f, TIE, FLOAT)]
    arith_texts = [arithmetic_text(tie, f) for f in arith]
    order_swaps = [f for f, (_, swapped) in zip(arith, arith_texts) if swapped]
    # Frames where the float64 order of equal Q5.16 scores changes the survivors or only their order, which
    # decides the offer order of the next frame and, at the last frame, rank 0
    lane_ties = [f for f in range(frames) if lane[f][0][LANE] != lane[f][0][TIE]]
    tie_ties = [f for f in range(frames) if tie[f][0][LANE] != tie[f][0][TIE]]
    lane_sets = sum(1 for f in lane_ties if differs(lane, f, LANE, TIE))
    tie_text = final_text(tree, tie, TIE)
    details.append(f"tie search (equal Q5.16 scores in float64 order) ends on the float64 bases: "
                   f"{tie_text == expected}; that order differs from the lane's at {len(lane_ties)} frames of the "
                   f"lane search, {lane_sets} of them changing its survivor set, and {len(tie_ties)} of the tie "
                   f"search")

    # Widest float64 spread of a group of equal Q5.16 scores whose members the float64 order keeps or ranks
    # otherwise, over the lane search: below one Q5.16 step the group is a tie at the lane's resolution
    widest = 0.0
    for f in lane_ties:
        kept, candidates, _ = lane[f]
        for v in {candidates[n][0] for n in kept[LANE] + kept[TIE]}:
            if [n for n in kept[LANE] if candidates[n][0] == v] != [n for n in kept[TIE] if candidates[n][0] == v]:
                values = [y for x, y, _ in candidates.values() if x == v and y != floating.zero]
                widest = max(widest, max(values) - min(values))
    step = 1.0 / fixed.scale
    details.append(f"widest float64 spread of a reordered group of equal Q5.16 scores: {widest:.3g} nats "
                   f"({widest / step:.3g} Q5.16 steps)")

    # Survivors of the last frame that share the lane's best score
    last_kept, last_candidates, _ = lane[-1]
    top = last_candidates[last_kept[LANE][0]][0]
    sharing = [n for n in last_kept[LANE] if last_candidates[n][0] == top]
    values = [last_candidates[n][1] for n in sharing]
    final_tie = len(sharing) > 1
    line = f"last frame: {len(sharing)} survivors share the best Q5.16 score"
    if final_tie:
        line += (f", float64 {max(values) - min(values):.3g} nats apart; full CTC log P of them (last bases) "
                 + ", ".join(f"{tree.text(n)[-6:]}: {beam_check.ctc_log_probability(exact_logp, tree.text(n)):.4f}"
                             for n in sharing))
    details.append(line)
    details.append(f"arithmetic frames of the tie search: {len(arith)}, {len(order_swaps)} with live candidates "
                   f"ordered otherwise")
    details += ["  " + text for text, _ in arith_texts[:6]]
    first_set = next((f for f in lane_ties if differs(lane, f, LANE, TIE)), None)
    if first_set is not None:
        details.append(f"lane search, first frame where the float64 order of ties changes its survivor set: "
                       f"{first_set}, logits {[int(v) for v in logits[first_set]]}, {group_text(lane, first_set)}"
                       f"{spread_text(lane, first_set)}")

    if tie_text == expected:
        # Tie frames that decide: lane order before k and float64 order from k on, float64 order up to k and
        # lane order after it, and float64 order at frame k alone
        first_needed = max((k for k in lane_ties
                            if final_text(tree, run(lambda f, k=k: TIE if f >= k else LANE, resume=(k, lane)),
                                          TIE) == expected), default=None)
        last_needed = min((k for k in tie_ties
                           if final_text(tree, run(lambda f, k=k: TIE if f <= k else LANE, resume=(k + 1, tie)),
                                         TIE if k == frames - 1 else LANE) == expected), default=None)
        alone = [k for k in lane_ties
                 if final_text(tree, run(lambda f, k=k: TIE if f == k else LANE, resume=(k, lane)),
                               TIE if k == frames - 1 else LANE) == expected]
        details.append(f"float64 order of ties needed from frame {first_needed} (lane order before it) and up to "
                       f"frame {last_needed} (lane order after it); frames where it alone suffices: {alone}")
        decisive = (frames - 1 if frames - 1 in alone and final_tie else
                    next((k for k in alone if differs(lane, k, LANE, TIE)), alone[0]) if alone else first_needed)
        shared = sum(1 for row in logits if sum(1 for v in row if v == row.max()) > 1)
        if decisive is not None:
            details.append(f"deciding frame {decisive}: logits {[int(v) for v in logits[decisive]]}, lane: "
                           f"{group_text(lane, decisive)}{spread_text(lane, decisive)}")
        where = (f"the float64 order at frame {decisive} alone gives them ({len(alone)} such frames)" if alone else
                 f"it is needed from frame {first_needed} to {last_needed}")
        discards = (f"; the lane's other differences are {len(arith)} frames of LZ discards (2.4, 3.5), which "
                    f"do not change the bases" if arith and not order_swaps else
                    f"; {len(order_swaps)} frames order live candidates otherwise, which do not change the bases"
                    if order_swaps else "")
        at = (f"the lane has {group_text(lane, decisive)}{spread_text(lane, decisive)}"
              if decisive != frames - 1 or not final_tie else
              f"{len(sharing)} survivors of the last frame share the best Q5.16 score, "
              f"float64 {max(values) - min(values):.3g} nats apart")
        reason = (f"tie: ordering only the lane's equal Q5.16 scores by float64 gives the float64 bases; "
                  f"{where}, where {at}; reordered groups at most {widest:.2g} nats apart in float64 "
                  f"({widest / step:.2g} Q5.16 steps); {shared} of {frames} frames share the largest logit"
                  f"{discards}")
        if widest >= step:
            # Equal Q5.16 scores that float64 separates by a step or more come from the arithmetic
            return "b", "arithmetic behind equal scores: " + reason, margin, details
        return "a", reason, margin, details

    # (b): the approximation whose removal, with ties in float64 order, gives the float64 bases
    variants = [
        ("rounded float64 log-probabilities", FixedNumbers(logits, "float")),
        ("a rounded exact log-add", FixedNumbers(logits, table=False)),
        ("no saturation", FixedNumbers(logits, saturate=False)),
        ("all three", FixedNumbers(logits, "float", False, False)),
        ("all three and 40 fraction bits", FixedNumbers(logits, "float", False, False, 40)),
    ]
    explained = []
    for label, numbers in variants:
        record = run(lambda f: TIE, numbers)
        same = final_text(tree, record, TIE) == expected
        details.append(f"tie search with {label}: float64 bases: {same}")
        if same:
            explained.append(label)
    if not explained:
        return "?", "neither the tie order nor a removed approximation gives the float64 bases", margin, details
    # Frames where the Q5.16 scores rank the kept candidates otherwise than float64, the set aside
    ranked = [f for f in range(frames) if tie[f][0][TIE] != tie[f][0][FLOAT]]
    first = order_swaps[0] if order_swaps else ranked[0] if ranked else None
    where = f"first at frame {first}"
    if first is not None:
        kept, candidates, _ = tie[first]
        place = next(i for i, (m, n) in enumerate(zip(kept[TIE], kept[FLOAT])) if m != n)
        ours, theirs = kept[TIE][place], kept[FLOAT][place]
        x = (candidates[ours][0] - candidates[theirs][0]) / fixed.scale
        y = candidates[ours][1] - candidates[theirs][1]
        where += (f", where at place {place} the Q5.16 scores put {tree.text(ours)[-8:] or 'the empty prefix'} "
                  f"{x:.3g} nats above {tree.text(theirs)[-8:] or 'the empty prefix'}, which float64 scores "
                  + (f"{abs(y):.3g} nats {'below' if y < 0 else 'above'} it" if y else "equal to it"))
    reason = (f"arithmetic: with equal Q5.16 scores in float64 order the lane still ends elsewhere; the Q5.16 "
              f"values rank candidates otherwise than float64 at {len(ranked)} frames, {len(arith)} of them "
              f"changing the survivor set; {where}; float64 bases with {explained[0]}"
              + (f" (also {', '.join(explained[1:])})" if explained[1:] else ""))
    return "b", reason, margin, details


def classify(paths, threshold, jobs, verbose):
    directories = []
    for path in paths:
        if (path / "logits.npy").exists():
            directories.append(path)
        else:
            directories.extend(sorted(p.parent for p in path.rglob("logits.npy")))
    with multiprocessing.Pool(jobs) as pool:
        results = [r for r in pool.map(beam_check.check_chunk, directories, chunksize=1) if r is not None]
    misses = [r for r in results if r["observed"] != r["expected"]]
    equal = len(results) - len(misses)
    print(f"{equal} of {len(results)} chunks equal, {len(misses)} misses, "
          f"{sum(1 for r in misses if r['margin'] > threshold)} with a margin above {threshold:g} nats")
    traced = [r["directory"] for r in misses if r["margin"] > threshold]
    with multiprocessing.Pool(jobs) as pool:
        classes = pool.map(classify_chunk, traced, chunksize=1)
    counts = {}
    for directory, (label, reason, margin, details) in zip(traced, classes):
        counts[label] = counts.get(label, 0) + 1
        print(f"({label}) {directory} margin {margin:.4g} nats: {reason}")
        if verbose:
            for line in details[1:]:
                print("    " + line)
    print("classes: " + ", ".join(f"({k}) {v}" for k, v in sorted(counts.items())) if counts else "classes: none")
    return 1 if counts.get("c") or counts.get("?") else 0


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
    parser.add_argument("--classify", action="store_true",
                        help="classify every beam_check.py miss below path whose margin is above --threshold")
    parser.add_argument("--threshold", type=float, default=1e-6, help="margin in nats above which --classify traces")
    parser.add_argument("--details", action="store_true", help="with --classify, print the frames behind each class")
    args = parser.parse_args()
    if args.classify:
        return classify([args.path], args.threshold, args.jobs, args.details)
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
