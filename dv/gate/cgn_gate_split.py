#!/usr/bin/env python3
# =============================================================================
# cgn_gate_split.py
# One file per module of a hierarchical netlist
# =============================================================================
"""Split a Yosys netlist into one file per module, named after the module, for
Verilator's library search (-y). Modules that the front end named after their
instance path (cgn_vpu_lane$cgn_top_pnr.u_top.u_vpu.g_lane[0].u_lane) are
renamed to plain identifiers (cgn_vpu_lane__u_vpu__g_lane_0__u_lane), in their
headers and wherever they are instantiated.
"""

import argparse
import pathlib
import re
import sys

ESCAPED_RE = re.compile(r'\\(cgn_\w+)\$(\S+)\s')
MODULE_RE = re.compile(r'^module\s+(\S+)\s*\(')
PATH_PREFIX = 'cgn_top_pnr.u_top.'


def plain_name(unit, path):
    if path.startswith(PATH_PREFIX):
        path = path[len(PATH_PREFIX):]
    parts = [re.sub(r'\W+', '_', part).strip('_') for part in path.split('.')]
    return unit + '__' + '__'.join(parts) + ' '


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('netlist', type=pathlib.Path)
    parser.add_argument('-o', '--output', type=pathlib.Path, required=True, help='output folder')
    args = parser.parse_args()

    args.output.mkdir(parents=True, exist_ok=True)
    for stale in args.output.glob('*.v'):
        stale.unlink()

    renamed = {}

    def rename(match):
        name = plain_name(match.group(1), match.group(2))
        original = renamed.setdefault(name, match.group(0))
        if original != match.group(0):
            sys.exit(f'{match.group(0).strip()} and {original.strip()} both become {name.strip()}')
        return name

    modules = []
    lines = []
    name = None
    with open(args.netlist) as netlist:
        for line in netlist:
            if '\\cgn_' in line:
                line = ESCAPED_RE.sub(rename, line)
            if name is None:
                match = MODULE_RE.match(line)
                if match:
                    name = match.group(1)
                    lines = []
            if name is not None:
                lines.append(line)
                if line.startswith('endmodule'):
                    (args.output / f'{name}.v').write_text(''.join(lines))
                    modules.append(name)
                    name = None
    if name is not None:
        sys.exit(f'{args.netlist}: module {name} has no end')
    if len(set(modules)) != len(modules):
        sys.exit(f'{args.netlist}: a module is defined twice')
    if not modules:
        sys.exit(f'{args.netlist}: no modules')
    print(f'{len(modules)} modules written to {args.output}, {len(renamed)} renamed')


if __name__ == '__main__':
    main()
