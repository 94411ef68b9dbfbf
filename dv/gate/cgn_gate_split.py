#!/usr/bin/env python3
# =============================================================================
# cgn_gate_split.py
# Netlist split per module, cells written as assignments
# =============================================================================
"""Split a Yosys netlist into one file per module, named after the module, for
Verilator's library search (-y).

Modules that the front end named after their instance path
(cgn_vpu_lane$cgn_top_pnr.u_top.u_vpu.g_lane[0].u_lane) are renamed to plain
identifiers (cgn_vpu_lane__u_vpu__g_lane_0__u_lane), in their headers and
wherever they are instantiated.

With --cells, every instance of a combinational cell of that file (as written
by cgn_gate_cells.py) is replaced by one continuous assignment per connected
output, the cell function with its pins replaced by their nets. Verilator
inlines cell instances in a time that grows with the square of their number
in a module, and assignments avoid that step.

With --primitives as well, an output whose cell and pin name a user-defined
primitive of that file (cell__pin, as written by cgn_gate_cells.py --udp) is
written as an instance of the primitive instead, which takes Icarus far less
memory than the operators of an assignment.
"""

import argparse
import pathlib
import re
import sys

ESCAPED_RE = re.compile(r'\\(cgn_\w+)\$(\S+)\s')
MODULE_RE = re.compile(r'^module\s+(\S+)\s*\(')
INSTANCE_RE = re.compile(r'^\s+(\w+)\s+(\S+)\s+\($')
PIN_RE = re.compile(r'^\s*\.(\w+)\((.*)\),?$')
CELL_MODULE_RE = re.compile(r'^module\s+(\w+)\s*\(')
CELL_PORT_RE = re.compile(r'^\s+(input|output)\s+(\w+)')
CELL_ASSIGN_RE = re.compile(r'^\s+assign\s+(\w+)\s*=\s*(.*);$')
PRIMITIVE_RE = re.compile(r'^primitive\s+(\w+)\s*\(([^)]*)\);')
PATH_PREFIX = 'cgn_top_pnr.u_top.'


class CellFunction:
    def __init__(self):
        self.inputs = []
        self.outputs = {}


def read_cells(path):
    cells = {}
    cell = None
    for line in path.read_text().splitlines():
        match = CELL_MODULE_RE.match(line)
        if match:
            cell = cells.setdefault(match.group(1), CellFunction())
            continue
        if cell is None:
            continue
        match = CELL_PORT_RE.match(line)
        if match and match.group(1) == 'input':
            cell.inputs.append(match.group(2))
        match = CELL_ASSIGN_RE.match(line)
        if match:
            cell.outputs[match.group(1)] = match.group(2)
    if not cells:
        sys.exit(f'{path}: no cells')
    return cells


def read_primitives(path):
    primitives = {}
    for line in path.read_text().splitlines():
        match = PRIMITIVE_RE.match(line)
        if match:
            primitives[match.group(1)] = [pin.strip() for pin in match.group(2).split(',')][1:]
    if not primitives:
        sys.exit(f'{path}: no primitives')
    return primitives


def plain_name(unit, path):
    if path.startswith(PATH_PREFIX):
        path = path[len(PATH_PREFIX):]
    parts = [re.sub(r'\W+', '_', part).strip('_') for part in path.split('.')]
    return unit + '__' + '__'.join(parts) + ' '


def cell_assignments(cells, primitives, kind, name, pin_lines):
    cell = cells[kind]
    nets = {}
    for line in pin_lines:
        match = PIN_RE.match(line)
        if not match:
            sys.exit(f'{name}: cannot read pin line "{line.strip()}"')
        nets[match.group(1)] = match.group(2)

    def substitute(match):
        pin = match.group(0)
        if pin not in cell.inputs:
            return pin
        if not nets.get(pin, '').strip():
            sys.exit(f'{kind} {name}: input {pin} is not connected')
        return f'({nets[pin]})'

    lines = []
    for output, function in cell.outputs.items():
        net = nets.get(output, '').strip()
        primitive = f'{kind}__{output}'
        if net and primitive in primitives:
            terminals = [nets[output]]
            for pin in primitives[primitive]:
                if not nets.get(pin, '').strip():
                    sys.exit(f'{kind} {name}: input {pin} is not connected')
                terminals.append(nets[pin])
            lines.append(f'  {primitive} ({", ".join(terminals)});\n')
        elif net:
            expression = re.sub(r"(?<!')\b[A-Za-z_]\w*\b", substitute, function)
            lines.append(f'  assign {nets[output]} = {expression};\n')
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('netlist', type=pathlib.Path)
    parser.add_argument('-o', '--output', type=pathlib.Path, required=True, help='output folder')
    parser.add_argument('--cells', type=pathlib.Path, help='combinational cells to write as assignments')
    parser.add_argument('--primitives', type=pathlib.Path, help='user-defined primitives of those cells')
    args = parser.parse_args()

    cells = read_cells(args.cells) if args.cells else {}
    primitives = read_primitives(args.primitives) if args.primitives else {}
    if primitives and not cells:
        sys.exit('--primitives needs --cells')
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
    instance = None
    num_assigned = 0
    with open(args.netlist) as netlist:
        for line in netlist:
            if '\\cgn_' in line:
                line = ESCAPED_RE.sub(rename, line)

            # Module boundaries
            if name is None:
                match = MODULE_RE.match(line)
                if match:
                    name = match.group(1)
                    lines = []
                else:
                    continue

            # Combinational cells
            if instance is not None:
                if line.strip() == ');':
                    lines += cell_assignments(cells, primitives, instance[0], instance[1], instance[2])
                    num_assigned += 1
                    instance = None
                else:
                    instance[2].append(line)
                continue
            match = INSTANCE_RE.match(line)
            if match and match.group(1) in cells:
                instance = (match.group(1), match.group(2), [])
                continue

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
    print(f'{len(modules)} modules written to {args.output}, {len(renamed)} renamed, '
          f'{num_assigned} cells written as {"primitives" if primitives else "assignments"}')


if __name__ == '__main__':
    main()
