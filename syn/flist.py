#!/usr/bin/env python3
# =============================================================================
# flist.py
# Flatten a Verilog file list into absolute paths
# =============================================================================

import argparse
import os
import sys


def expand(list_path, root, files, incdirs):
    with open(list_path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue

            if line.startswith("-f "):
                expand(os.path.join(root, line[3:].strip()), root, files, incdirs)
            elif line.startswith("+incdir+"):
                incdirs.extend(os.path.join(root, d) for d in line[8:].split("+") if d)
            elif line.startswith("-I"):
                incdirs.append(os.path.join(root, line[2:].strip()))
            elif line.startswith("-") or line.startswith("+"):
                sys.exit(f"{list_path}: unsupported option '{line}'")
            else:
                files.append(os.path.join(root, line))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("file_list")
    parser.add_argument("--root", default=".", help="directory the list paths are relative to")
    parser.add_argument("--incdirs", action="store_true", help="print include directories instead")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    files = []
    incdirs = []
    expand(os.path.join(root, args.file_list), root, files, incdirs)

    chosen = incdirs if args.incdirs else files
    seen = set()
    for path in chosen:
        path = os.path.normpath(path)
        if path not in seen:
            seen.add(path)
            print(path)


if __name__ == "__main__":
    main()
