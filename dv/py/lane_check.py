#!/usr/bin/env python3
# =============================================================================
# lane_check.py
# Bit-exact decoder lane in Python against dumped results
# =============================================================================
#
# Reads one or more dump directories; a directory that is not itself a dump is searched
# for dumps below it. Files of a dump directory:
#
#   logits.npy   int16 [frames, 5], Q5.10 logits of the final layer, widened to Q5.13 here
#   model.bin    model image, of which the quality table at offset 1,056 is used
#   meta.txt     "<key> <value>" lines of the model, of which "beam" is used
#   result.bin   result area predicted by the C++ model (2,176 bytes, unwritten bytes 0)
#   chunk.txt    optional, testbench lines "status" and "bases" (read from the result area)
#
# The lane is written again here from doc/decoder.rst (log-add table, log-softmax, fold,
# insert-only queue, renormalization, traceback, qualities, moves) without the C++
# model, and its result area is compared byte for byte with result.bin, and its bases
# with the testbench's bases where chunk.txt is present.

import argparse
import math
import pathlib
import sys

import numpy as np

LZ = -262144
TOP = 262143
LOG_ADD_SPAN = 65536
SCORE_LZ = -2097152
SCORE_TOP = 2097151
SCORE_LOG_ADD_SPAN = 786432
MAX_BEAM = 32
QUAL_OFFSET = 1056
RESULT_QUAL_OFFSET = 1024
RESULT_MOVE_OFFSET = 2048
RESULT_BYTES = 2176
HASH_POLY = 0x800000300001
HASH_INIT = 0x9E3779B97F4A
BASES = "-ACGT"

TABLE = [math.floor(8192.0 * math.log(1.0 + math.exp(-j / 32.0)) + 0.5) for j in range(256)] + [0]
SCORE_TABLE = [math.floor(65536.0 * math.log(1.0 + math.exp(-j / 32.0)) + 0.5) for j in range(384)] + [0]


# -----------------------------------------------------------------------------
# Q5.13 log-softmax and Q5.16 search arithmetic
# -----------------------------------------------------------------------------
def sat(x):
    return LZ if x < LZ else TOP if x > TOP else x


def sat_score(x):
    return SCORE_LZ if x < SCORE_LZ else SCORE_TOP if x > SCORE_TOP else x


def add(a, y):
    return SCORE_LZ if a == SCORE_LZ or y == LZ else sat_score(a + 8 * y)


def log_add(a, b):
    high, low = (a, b) if a >= b else (b, a)
    if low == LZ:
        return high
    d = high - low
    if d >= LOG_ADD_SPAN:
        return high
    i, r = divmod(d, 256)
    return sat(high + TABLE[i] - (((TABLE[i] - TABLE[i + 1]) * r + 128) // 256))


def score_log_add(a, b):
    high, low = (a, b) if a >= b else (b, a)
    if low == SCORE_LZ:
        return high
    d = high - low
    if d >= SCORE_LOG_ADD_SPAN:
        return high
    i, r = divmod(d, 2048)
    step = SCORE_TABLE[i] - SCORE_TABLE[i + 1]
    return sat_score(high + SCORE_TABLE[i] - ((step * r + 1024) // 2048))


def log_softmax(frame):
    """Section 2.4: offsets against the largest widened logit m, then the left fold over them.

    A frame of five log zeros (m = LZ13) is read as five equal logits, d[c] = 0 for every c.
    """
    wide = [8 * int(v) for v in frame]
    top = max(wide)
    if top == LZ:
        offsets = [0] * 5
    else:
        offsets = [LZ if w == LZ else sat(w - top) for w in wide]
    norm = offsets[0]
    for c in range(1, 5):
        norm = log_add(norm, offsets[c])
    return [LZ if d == LZ else sat(d - norm) for d in offsets]


class Hash:
    def __init__(self, width):
        self.mask = (1 << width) - 1
        self.top = width - 1
        self.poly = HASH_POLY & self.mask
        self.initial = HASH_INIT & self.mask

    def extend(self, value, base):
        code = base - 1
        for bit in (1, 0):
            feedback = ((value >> self.top) & 1) ^ ((code >> bit) & 1)
            value = (value << 1) & self.mask
            if feedback:
                value ^= self.poly
        return value


# -----------------------------------------------------------------------------
# Beam search
# -----------------------------------------------------------------------------
def decode(logits, width, hasher):
    """Returns the path class of every frame and the log-probabilities."""
    survivors = [dict(h=hasher.initial, ph=0, last=0, pb=0, pnb=SCORE_LZ, score=0, parent=0, cls=0)]
    words = []
    logps = []
    for frame in logits:
        y = log_softmax(frame)
        logps.append(y)

        fold = {}
        dropped = set()
        for q, beam in enumerate(survivors):
            if beam["last"] == 0:
                continue
            for p, other in enumerate(survivors):
                if other["h"] == beam["ph"]:
                    fold[q] = p
                    dropped.add((p, beam["last"]))
                    break

        queue = []

        def insert(entry):
            position = sum(1 for e in queue if e["score"] >= entry["score"])
            if position >= width:
                return
            queue.insert(position, entry)
            if len(queue) > width:
                queue.pop()

        def offer(entry):
            for index, old in enumerate(queue):
                if old["h"] == entry["h"]:
                    queue.pop(index)
                    merged = dict(old if old["score"] >= entry["score"] else entry)
                    merged["pb"] = score_log_add(old["pb"], entry["pb"])
                    merged["pnb"] = score_log_add(old["pnb"], entry["pnb"])
                    merged["score"] = score_log_add(merged["pb"], merged["pnb"])
                    insert(merged)
                    return
            insert(entry)

        for p, beam in enumerate(survivors):
            for slot in range(5):
                if (p, slot) in dropped:
                    continue
                if slot == 0:
                    entry = dict(beam, parent=p, cls=0, pb=add(beam["score"], y[0]),
                                 pnb=add(beam["pnb"], y[beam["last"]]) if beam["last"] else SCORE_LZ)
                    if p in fold:
                        source = survivors[fold[p]]
                        c = beam["last"]
                        extension = add(source["pb"], y[c]) if c == source["last"] else add(source["score"], y[c])
                        same = score_log_add(entry["pb"], entry["pnb"])
                        entry["pnb"] = score_log_add(entry["pnb"], extension)
                        if same < extension:
                            entry["parent"] = fold[p]
                            entry["cls"] = c
                else:
                    pnb = add(beam["pb"], y[slot]) if slot == beam["last"] else add(beam["score"], y[slot])
                    entry = dict(h=hasher.extend(beam["h"], slot), ph=beam["h"], last=slot, pb=SCORE_LZ, pnb=pnb,
                                 parent=p, cls=slot)
                entry["score"] = score_log_add(entry["pb"], entry["pnb"])
                if entry["score"] != SCORE_LZ:
                    offer(entry)

        best = queue[0]["score"]
        for entry in queue:
            for key in ("pb", "pnb", "score"):
                entry[key] = SCORE_LZ if entry[key] == SCORE_LZ else sat_score(entry[key] - best)
        words.append([(entry["parent"], entry["cls"]) for entry in queue])
        survivors = queue

    path = [0] * len(words)
    rank = 0
    for f in range(len(words) - 1, -1, -1):
        parent, cls = words[f][rank]
        path[f] = cls
        rank = parent
    return path, logps


def result_area(path, logps, quality):
    area = bytearray(RESULT_BYTES)
    count = 0
    for f, cls in enumerate(path):
        if cls == 0:
            continue
        y = logps[f][cls]
        index = 0 if y >= 0 else min(255, (-y) // 32)
        area[count] = ord(BASES[cls])
        area[RESULT_QUAL_OFFSET + count] = quality[index]
        area[RESULT_MOVE_OFFSET + f // 8] |= 1 << (f % 8)
        count += 1
    return bytes(area), count


def read_meta(path):
    meta = {}
    if path.exists():
        for line in path.read_text().split("\n"):
            fields = line.split()
            if fields:
                meta[fields[0]] = fields[1] if len(fields) > 1 else ""
    return meta


def main():
    parser = argparse.ArgumentParser(description="Bit-exact decoder lane against dumped results.")
    parser.add_argument("dirs", nargs="+", type=pathlib.Path)
    parser.add_argument("--hash-width", type=int, default=48)
    args = parser.parse_args()

    directories = []
    for path in args.dirs:
        if (path / "logits.npy").exists():
            directories.append(path)
        else:
            directories.extend(sorted(p.parent for p in path.rglob("logits.npy")))

    hasher = Hash(args.hash_width)
    passed = failed = 0
    for directory in directories:
        logits = np.load(directory / "logits.npy")
        quality = (directory / "model.bin").read_bytes()[QUAL_OFFSET:QUAL_OFFSET + 256]
        meta = read_meta(directory / "meta.txt")
        beam = int(meta.get("beam", "8"))
        width = 1 if beam == 0 else min(beam, MAX_BEAM)
        path, logps = decode(logits, width, hasher)
        area, count = result_area(path, logps, quality)
        bases = area[:count].decode()

        predicted = (directory / "result.bin").read_bytes()
        if predicted == area:
            passed += 1
        else:
            failed += 1
            first = next(i for i in range(RESULT_BYTES) if predicted[i] != area[i])
            print(f"FAIL {directory} model result area: first difference at byte {first}, "
                  f"expected 0x{area[first]:02x}, model 0x{predicted[first]:02x}")

        chunk = read_meta(directory / "chunk.txt")
        if chunk and chunk.get("status", "0") == "0":
            observed = chunk.get("bases", "")
            if observed == bases:
                passed += 1
            else:
                failed += 1
                print(f"FAIL {directory} RTL bases: expected {count} bases, observed {len(observed)}")

    if not directories:
        print("no dump directories found")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
