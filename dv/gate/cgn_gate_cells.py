#!/usr/bin/env python3
# =============================================================================
# cgn_gate_cells.py
# Behavioural combinational cells from Liberty functions
# =============================================================================
"""Write one continuous assignment per output pin for every combinational cell
of the given Liberty files, for Verilator gate-level builds.

With --udp, also write one user-defined primitive per output pin (cell__pin)
whose table holds the function's value for every pattern of 0, 1 and X, for
Icarus runs, where a primitive costs far less memory than the operators of an
assignment.

With --check, also write an Icarus testbench that drives every pattern of 0, 1
and X on the inputs of each cell into the written models (renamed with a
prefix), the primitives and the PDK model of the same name, and fails on any
difference, X included.
"""

import argparse
import gzip
import itertools
import pathlib
import re
import sys

CELL_RE = re.compile(r'^\s*cell\s*\(\s*"?([\w]+)"?\s*\)\s*\{')
PIN_RE = re.compile(r'^\s*pin\s*\(\s*"?([\w]+)"?\s*\)\s*\{')
DIRECTION_RE = re.compile(r'^\s*direction\s*:\s*"?(\w+)"?\s*;')
FUNCTION_RE = re.compile(r'^\s*function\s*:\s*"([^"]*)"\s*;')
STATE_RE = re.compile(r'^\s*(ff|latch|ff_bank|latch_bank|statetable)\s*\(')
TRISTATE_RE = re.compile(r'^\s*three_state\s*:')
EXPRESSION_CHARS = re.compile(r'^[\w\s!*+^()]*$')
IMPLICIT_AND = re.compile(r'[\w)]\s+[\w(!]')
MAX_CHECK_INPUTS = 10


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = []
        self.outputs = []
        self.functions = {}
        self.sequential = False


def open_liberty(path):
    if path.suffix == '.gz':
        return gzip.open(path, 'rt')
    return open(path)


# -----------------------------------------------------------------------------
# Liberty reader
# -----------------------------------------------------------------------------
def read_cells(path):
    cells = []
    cell = None
    pin = None
    direction = None
    depth = 0
    cell_depth = pin_depth = None
    with open_liberty(path) as handle:
        for line_number, line in enumerate(handle, 1):
            match = CELL_RE.match(line)
            if match and cell is None:
                cell = Cell(match.group(1))
                cell_depth = depth
            elif cell is not None:
                match = PIN_RE.match(line)
                if match and pin is None:
                    pin = match.group(1)
                    pin_depth = depth
                    direction = None
                elif STATE_RE.match(line):
                    cell.sequential = True
                elif pin is not None:
                    match = DIRECTION_RE.match(line)
                    if match:
                        direction = match.group(1)
                        if direction == 'input':
                            cell.inputs.append(pin)
                        elif direction == 'output':
                            cell.outputs.append(pin)
                        else:
                            sys.exit(f'{path}:{line_number}: {cell.name}.{pin} is {direction}')
                    match = FUNCTION_RE.match(line)
                    if match and direction == 'output':
                        cell.functions[pin] = match.group(1)
                    if TRISTATE_RE.match(line):
                        sys.exit(f'{path}:{line_number}: {cell.name}.{pin} is three-state')

            depth += line.count('{') - line.count('}')
            if pin is not None and depth <= pin_depth:
                pin = None
            if cell is not None and depth <= cell_depth:
                cells.append(cell)
                cell = None
    if depth != 0:
        sys.exit(f'{path}: unbalanced braces')
    return cells


# -----------------------------------------------------------------------------
# Function translation
# -----------------------------------------------------------------------------
def to_verilog(cell, pin, function):
    if not EXPRESSION_CHARS.match(function) or IMPLICIT_AND.search(function):
        sys.exit(f'{cell.name}.{pin}: cannot translate function "{function}"')
    for name in re.findall(r'[A-Za-z_]\w*', function):
        if name not in cell.inputs:
            sys.exit(f'{cell.name}.{pin}: function names {name}, which is not an input')
    expression = function.replace('!', '~').replace('*', '&').replace('+', '|')
    return re.sub(r'\b([01])\b', r"1'b\1", expression)


class Logic:
    """Verilog value 0, 1 or X, under the bitwise operators"""

    def __init__(self, value):
        self.value = value

    def __and__(self, other):
        if self.value == '0' or other.value == '0':
            return Logic('0')
        return Logic('1' if self.value == other.value == '1' else 'x')

    def __or__(self, other):
        if self.value == '1' or other.value == '1':
            return Logic('1')
        return Logic('0' if self.value == other.value == '0' else 'x')

    def __xor__(self, other):
        if 'x' in (self.value, other.value):
            return Logic('x')
        return Logic('1' if self.value != other.value else '0')

    def __invert__(self):
        return Logic({'0': '1', '1': '0'}.get(self.value, 'x'))


def evaluator(expression):
    # Python gives ~, &, ^ and | the same precedence order as Verilog
    text = expression.replace("1'b0", "Logic('0')").replace("1'b1", "Logic('1')")
    code = compile(text, expression, 'eval')

    def evaluate(values):
        names = {name: Logic(value) for name, value in values.items()}
        names['Logic'] = Logic
        return eval(code, {'__builtins__': {}}, names).value
    return evaluate


def primitive_name(cell, pin):
    return f'{cell.name}__{pin}'


def cell_primitives(cell):
    if not cell.inputs:
        return ''
    lines = []
    for pin in cell.outputs:
        evaluate = evaluator(to_verilog(cell, pin, cell.functions[pin]))
        lines.append(f'primitive {primitive_name(cell, pin)} ({pin}, {", ".join(cell.inputs)});')
        lines.append(f'  output {pin};')
        lines.append(f'  input {", ".join(cell.inputs)};')
        lines.append('  table')
        for pattern in itertools.product('01x', repeat=len(cell.inputs)):
            value = evaluate(dict(zip(cell.inputs, pattern)))
            lines.append(f'    {" ".join(pattern)} : {value};')
        lines.append('  endtable')
        lines.append('endprimitive\n')
    return '\n'.join(lines)


def cell_module(cell, prefix):
    ports = [f'    output {name}' for name in cell.outputs]
    ports += [f'    input  {name}' for name in cell.inputs]
    lines = [f'module {prefix}{cell.name} (']
    lines.append(',\n'.join(ports))
    lines.append(');')
    for name in cell.outputs:
        lines.append(f'  assign {name} = {to_verilog(cell, name, cell.functions[name])};')
    lines.append('endmodule\n')
    return '\n'.join(lines)


def combinational(cells):
    kept = []
    for cell in cells:
        if cell.sequential or not cell.outputs:
            continue
        missing = [name for name in cell.outputs if name not in cell.functions]
        if missing:
            sys.exit(f'{cell.name}: output {missing[0]} has no function')
        kept.append(cell)
    return kept


# -----------------------------------------------------------------------------
# Comparison testbench
# -----------------------------------------------------------------------------
def check_bench(cells, prefix, primitives):
    lines = ['`timescale 1ns / 10ps\n', 'module tb_gate_cells;\n', '  int unsigned num_errors;\n']
    for index, cell in enumerate(cells):
        if len(cell.inputs) > MAX_CHECK_INPUTS:
            sys.exit(f'{cell.name}: too many inputs to sweep')
        width = max(len(cell.inputs), 1)
        lines.append(f'  logic [{width - 1}:0] in_{index};')
        for side in ('pdk', 'lite', 'udp'):
            lines.append(f'  wire [{len(cell.outputs) - 1}:0] {side}_{index};')
        for side, module in (('pdk', cell.name), ('lite', prefix + cell.name)):
            connections = [f'.{name}({side}_{index}[{bit}])' for bit, name in enumerate(cell.outputs)]
            connections += [f'.{name}(in_{index}[{bit}])' for bit, name in enumerate(cell.inputs)]
            lines.append(f'  {module} u_{side}_{index} ({", ".join(connections)});')
        inputs = [f'in_{index}[{bit}]' for bit in range(len(cell.inputs))]
        for bit, pin in enumerate(cell.outputs):
            if primitives and cell.inputs:
                lines.append(f'  {primitive_name(cell, pin)} ({", ".join([f"udp_{index}[{bit}]"] + inputs)});')
            else:
                lines.append(f'  assign udp_{index}[{bit}] = lite_{index}[{bit}];')
        lines.append('')

    lines.append('  initial begin')
    lines.append('    int rest;')
    for index, cell in enumerate(cells):
        patterns = 3 ** len(cell.inputs)
        lines.append(f'    for (int value = 0; value < {patterns}; value++) begin')
        lines.append('      rest = value;')
        lines.append(f'      for (int position = 0; position < {max(len(cell.inputs), 1)}; position++) begin')
        lines.append(f"        in_{index}[position] = rest % 3 == 2 ? 1'bx : 1'(rest % 3);")
        lines.append('        rest /= 3;')
        lines.append('      end')
        lines.append('      #1;')
        lines.append(f'      if (pdk_{index} !== lite_{index} || pdk_{index} !== udp_{index}) begin')
        lines.append('        num_errors++;')
        lines.append(f'        $display("ERROR {cell.name} inputs %b: PDK %b, model %b, primitive %b", '
                     f'in_{index}, pdk_{index}, lite_{index}, udp_{index});')
        lines.append('      end')
        lines.append('    end')
    total = sum(3 ** len(cell.inputs) for cell in cells)
    lines.append(f'    $display("%0d cells, %0d patterns, %0d mismatches", {len(cells)}, {total}, num_errors);')
    lines.append('    if (num_errors == 0) $display("PASS");')
    lines.append('    else $display("FAIL");')
    lines.append('    $finish;')
    lines.append('  end\n')
    lines.append('endmodule')
    return '\n'.join(lines) + '\n'


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('liberty', nargs='+', type=pathlib.Path)
    parser.add_argument('-o', '--output', type=pathlib.Path, required=True)
    parser.add_argument('--check', type=pathlib.Path, help='comparison testbench to write')
    parser.add_argument('--check-prefix', default='lite_')
    parser.add_argument('--udp', type=pathlib.Path, help='user-defined primitives to write')
    args = parser.parse_args()

    cells = []
    for path in args.liberty:
        found = combinational(read_cells(path))
        if not found:
            sys.exit(f'{path}: no combinational cells')
        cells += found
    names = [cell.name for cell in cells]
    if len(set(names)) != len(names):
        sys.exit('a cell is defined twice')

    header = ['// Generated by cgn_gate_cells.py from'] + [f'//   {path.name}' for path in args.liberty]
    body = '\n'.join(cell_module(cell, '') for cell in cells)
    args.output.write_text('\n'.join(header) + '\n\n`timescale 1ns / 10ps\n\n' + body)

    primitives = ''
    if args.udp:
        primitives = '\n'.join(cell_primitives(cell) for cell in cells if cell.inputs)
        args.udp.write_text('\n'.join(header) + '\n\n`timescale 1ns / 10ps\n\n' + primitives)

    if args.check:
        lite = '\n'.join(cell_module(cell, args.check_prefix) for cell in cells)
        args.check.write_text('\n'.join(header) + '\n\n`timescale 1ns / 10ps\n\n' + lite + '\n'
                              + primitives + '\n' + check_bench(cells, args.check_prefix, bool(primitives)))
    print(f'{len(cells)} cells written to {args.output}')


if __name__ == '__main__':
    main()
