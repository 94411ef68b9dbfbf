#!/usr/bin/env python3
# =============================================================================
# mutant_copy.py
# Write a renamed, mutated copy of RTL files
# =============================================================================
import argparse
import pathlib
import re
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("table")
    parser.add_argument("files", nargs="+")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()
            if line and not line.startswith("#")]
    header = rows[0]
    table = [dict(zip(header, row)) for row in rows[1:]]
    row = next((entry for entry in table if entry["id"] == args.mutant), None)
    if row is None:
        sys.exit(f"mutant_copy: {args.mutant} is not in {args.table}")

    suffix = "_" + args.mutant.lower()
    texts = {pathlib.Path(name).name: pathlib.Path(name).read_text() for name in args.files}
    target = pathlib.Path(row["file"]).name
    if target not in texts:
        sys.exit(f"mutant_copy: {row['file']} is not among the files given")

    # Mutation, at the line the table names
    lines = texts[target].splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        sys.exit(f"mutant_copy: line {row['line']} of {target} no longer holds the mutated text")
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    texts[target] = "".join(lines)

    # Module renames, so the copy can sit beside the original
    names = [name for text in texts.values() for name in re.findall(r"^\s*module\s+(\w+)", text, re.M)]
    pattern = re.compile(r"\b(" + "|".join(map(re.escape, names)) + r")\b")
    output = "".join(pattern.sub(lambda match: match.group(1) + suffix, text) for text in texts.values())
    pathlib.Path(args.output).write_text(output)


if __name__ == "__main__":
    main()
