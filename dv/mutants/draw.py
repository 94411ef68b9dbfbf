#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draw mutant lines with shuf and append them to the table
# =============================================================================
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ["cmd", "mtab", "dma", "sig", "spad", "seq", "mxu", "vpu", "beam", "trace", "regs"]
HEADER = "# Deliberate test bugs: each row is applied to a copy of rtl/ by dv/mutants/run.py, never to the product\n"
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r" == ", " != "),
    ("ne-eq", r" != ", " == "),
    ("and-or", r" && ", " || "),
    ("or-and", r" \|\| ", " && "),
    ("not-drop", r"!(?!=)", ""),
    ("lt-le", r" < ", " <= "),
    ("gt-ge", r" > ", " >= "),
    ("ge-gt", r" >= ", " > "),
    ("add-sub", r" \+ ", " - "),
    ("sub-add", r" - ", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("bitand-or", r" & ", " | "),
    ("bitor-and", r" \| ", " & "),
    ("xor-or", r" \^ ", " | "),
    ("inv-drop", r"~(?=[\w(])", ""),
    ("shr-shl", r" >> ", " << "),
    ("fill-ones", r"'0\b", "'1"),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|count|ptr|busy|done|pending|full|empty|credit|last|first")
SKIP = re.compile(r"^\s*(//|`|logic\b|input\b|output\b|localparam\b|parameter\b|typedef\b|module\b|endmodule\b|"
                  r"import\b|function\b|endfunction\b|for\b|end\b|else\b|begin\b|always|assign\s+\w+\s*=\s*'0;|\.)")

# Reset tests and constant loads (mostly reset values) make trivial or equivalent mutants
RESET = re.compile(r"\bif \(!rst_ni\)")
CONSTANT = re.compile(r"(<=|=)\s*(\'[01]|\d*\'[bdh][0-9a-fA-F_]+|\d+|[A-Z]\w*)\s*;\s*$")


def candidates():
    rows = []
    for unit in UNITS:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if "table" in path.name:
                continue
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert:
                    if "endif" in text:
                        in_assert = False
                    continue
                if SKIP.match(text) or RESET.search(text) or CONSTANT.search(text) or not text.strip():
                    continue
                code = text.split("//")[0]
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((unit, kind, str(path.relative_to(ROOT)), number, code.rstrip()))
    return rows


def shuf(lines, count, seed):
    scratch = ROOT / "build/mutants"
    scratch.mkdir(parents=True, exist_ok=True)
    (scratch / "draw_lines").write_text("\n".join(lines) + "\n")
    (scratch / "draw_seed").write_bytes((seed * 4096).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={scratch / 'draw_seed'}",
                          str(scratch / "draw_lines")], capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def test_for(unit):
    if (ROOT / "dv/unit" / unit).is_dir():
        return f"unit:{unit}"
    return "top:smoke"


def main():
    seed = sys.argv[1] if len(sys.argv) > 1 else "cgn"
    per_class = int(sys.argv[2]) if len(sys.argv) > 2 else 15
    existing = []
    if TABLE.exists():
        rows_text = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
        existing = [line.split("\t") for line in rows_text[1:] if line.strip()]
    taken = {(row[3], row[4]) for row in existing}
    pool = [row for row in candidates() if (row[2], str(row[3])) not in taken]
    rows = list(existing)
    next_id = len(existing) + 1
    for kind in ("control", "data"):
        keyed = [f"{row[2]}:{row[3]}" for row in pool if row[1] == kind]
        for key in shuf(keyed, per_class, f"{seed}-{kind}"):
            file_name, number = key.rsplit(":", 1)
            row = next(r for r in pool if r[2] == file_name and r[3] == int(number))
            code = row[4]
            operator = next((op for op in OPERATORS if re.search(op[1], code)), None)
            name, pattern, replacement = operator
            new = re.sub(pattern, replacement, code, count=1)
            rows.append([f"M{next_id:02d}", row[0], kind, file_name, number, name, code.strip(), new.strip(),
                         test_for(row[0])])
            next_id += 1
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(field) for field in row) + "\n")
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
