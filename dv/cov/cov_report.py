#!/usr/bin/env python3
# =============================================================================
# cov_report.py
# Merged RTL line, branch and cover point report
# =============================================================================

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
LARGEST_HOLES = 25


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------

def parse_ranges(text):
    lines = set()
    for part in text.split(','):
        if not part:
            continue
        if '-' in part:
            first, last = part.split('-')
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def read_points(path):
    """Yield (keys, count) for every point of a Verilator coverage data file."""
    with open(path, encoding='latin-1') as handle:
        for text in handle:
            if not text.startswith('C '):
                continue
            quote = text.rindex("'")
            keys = {}
            for field in text[3:quote].split('\x01'):
                if '\x02' in field:
                    name, value = field.split('\x02', 1)
                    keys[name] = value
            yield keys, int(text[quote + 1:])


class Point:
    def __init__(self, path, line, kind, comment, span):
        self.path = path
        self.line = line
        self.kind = kind
        self.comment = comment
        self.span = span
        self.count = 0


def collect(paths):
    """Merge points over instances and runs, keyed by source position."""
    points = {}
    user = defaultdict(int)
    for path in paths:
        for keys, count in read_points(path):
            kind = keys.get('t', '')
            page = keys.get('page', '')
            if kind == 'user' or page.startswith('v_user'):
                name = keys.get('o', '')
                user[name.split('.')[-1]] += count
                continue
            if kind not in ('line', 'branch'):
                continue
            source = os.path.normpath(keys.get('f', ''))
            if not source.startswith('rtl/'):
                continue
            line = int(keys.get('l', '0'))
            span = parse_ranges(keys.get('S', '')) or {line}
            key = (source, line, keys.get('n', ''), kind, keys.get('o', ''))
            if key not in points:
                points[key] = Point(source, line, kind, keys.get('o', ''), span)
                points[key].key = key
            points[key].count += count
    return list(points.values()), user


# -----------------------------------------------------------------------------
# Points the Verilated models never count
# -----------------------------------------------------------------------------

INSERT = re.compile(r'__vlCoverInsert\((\w+)->__Vcoverage \+ (\d+), first, \w+, "([^"]*)", (\d+), (\d+), '
                    r'"[^"]*", "v_(line|branch)/[^"]*", "([^"]*)"')
COUNT = re.compile(r'__Vcoverage\[(\d+)\]')


def model_dirs(root):
    found = []
    for name in sorted(os.listdir(root)) if os.path.isdir(root) else []:
        path = os.path.join(root, name)
        if os.path.isdir(path) and any(f.endswith('.mk') for f in os.listdir(path)):
            found.append(path)
    return found


def uncounted_points(directories):
    """Keys of points that every model registers but never increments."""
    seen = set()
    counted = set()
    for directory in directories:
        # Each model class counts into its own array, so an index is local to its class
        inserted = defaultdict(set)
        incremented = set()
        for name in os.listdir(directory):
            if not name.endswith('.cpp'):
                continue
            owner = re.sub(r'(__\d+)?(__Slow)?\.cpp$', '', name)
            with open(os.path.join(directory, name), encoding='latin-1') as handle:
                for text in handle:
                    match = INSERT.search(text)
                    if match:
                        array, index, source, line, column, kind, comment = match.groups()
                        # Every point is also registered once on a shared array of the symbol
                        # table, which no model increments. Its indices are not those of the
                        # class's own array, so they are left out of the match.
                        if array == 'vlSymsp':
                            continue
                        key = (os.path.normpath(source), int(line), column, kind, comment)
                        inserted[(owner, int(index))].add(key)
                    elif '__Vcoverage[' in text:
                        incremented.update((owner, int(i)) for i in COUNT.findall(text))
        for index, keys in inserted.items():
            seen |= keys
            if index in incremented:
                counted |= keys
    return seen - counted


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

class Exclusion:
    def __init__(self, number, pattern, selector, reason):
        self.number = number
        self.pattern = pattern
        self.selector = selector
        self.reason = reason
        self.lines_removed = 0
        self.branches_removed = 0


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith('#'):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not fields[2].strip():
                sys.exit(f'{path}:{number}: an exclusion needs a file, a selector and a reason')
            rules.append(Exclusion(number, fields[0], fields[1], fields[2].strip()))
    return rules


def ifndef_lines(text_lines, macro):
    """Lines inside `ifndef <macro> regions, directives included."""
    selected = set()
    stack = []
    for number, text in enumerate(text_lines, 1):
        token = text.strip().split()
        word = token[0] if token else ''
        if word in ('`ifdef', '`ifndef'):
            stack.append(word == '`ifndef' and len(token) > 1 and token[1] == macro)
        elif word in ('`else', '`elsif') and stack:
            stack[-1] = False
        elif word == '`endif' and stack:
            if stack[-1]:
                selected.add(number)
            stack.pop()
        if any(stack):
            selected.add(number)
    return selected


def default_arms(text_lines):
    """(first line, last line, text) of every default arm of a case statement."""
    arms = []
    for index, text in enumerate(text_lines):
        code = text.split('//')[0].strip()
        if not code.startswith('default:'):
            continue
        last = index
        depth = len(re.findall(r'\bbegin\b', code)) - len(re.findall(r'\bend\b', code))
        body = [code]
        while depth > 0 and last + 1 < len(text_lines):
            last += 1
            code = text_lines[last].split('//')[0].strip()
            depth += len(re.findall(r'\bbegin\b', code)) - len(re.findall(r'\bend\b', code))
            body.append(code)
        arms.append((index + 1, last + 1, ' '.join(' '.join(body).split())))
    return arms


def rule_lines(rule, path, text_lines):
    if not fnmatch.fnmatch(path, rule.pattern):
        return set()
    kind, _, argument = rule.selector.partition(':')
    if kind == 'uncounted':
        return set()
    if kind == 'ifndef':
        return ifndef_lines(text_lines, argument)
    if kind == 'arm':
        expression = re.compile(argument)
        selected = set()
        for first, last, body in default_arms(text_lines):
            if expression.search(body):
                selected.update(range(first, last + 1))
        return selected
    if kind == 'lines':
        return parse_ranges(argument)
    if kind == 'match':
        expression = re.compile(argument.replace('\\s', r'\s'))
        return {n for n, t in enumerate(text_lines, 1) if expression.search(t)}
    sys.exit(f'exclusion {rule.number}: unknown selector {rule.selector}')


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ratio(hit, total):
    if not total:
        return f'{"-":>7} / {"-":>5} {"-":>7}'
    return f'{hit:7d} / {total:5d} {percent(hit, total):7.1f}'


def expand_list(path, seen=None):
    """Sources of a Verilator file list, following nested -f lists."""
    sources = []
    if not os.path.exists(path):
        return sources
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith('-f '):
                sources += expand_list(text[3:].strip())
            elif text and not text.startswith('-') and not text.startswith('//'):
                sources.append(os.path.normpath(text))
    return sources


def has_logic(path):
    """Logic outside `ifndef SYNTHESIS regions, which hold assertion code only"""
    kept = []
    depth = 0
    with open(path, encoding='latin-1') as handle:
        for text in handle:
            word = text.strip()
            if depth:
                if word.startswith(('`ifdef', '`ifndef')):
                    depth += 1
                elif word.startswith('`endif'):
                    depth -= 1
            elif word.startswith('`ifndef SYNTHESIS'):
                depth = 1
            else:
                kept.append(text)
    return re.search(r'\balways(_ff|_comb|_latch)?\b', ''.join(kept)) is not None


def unit_of(path):
    parts = path.split('/')
    return parts[1] if len(parts) > 2 else parts[0]


def plan_cover_points(path):
    names = []
    if path and os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                names += re.findall(r'``(cp_[A-Za-z0-9_]+)``', text)
    return list(dict.fromkeys(names))


def holes(uncovered):
    """Group uncovered lines of each file into ranges, widest first."""
    ranges = []
    for path, lines in uncovered.items():
        ordered = sorted(lines)
        start = previous = None
        for line in ordered:
            if start is None:
                start = previous = line
            elif line <= previous + 2:
                previous = line
            else:
                ranges.append((path, start, previous))
                start = previous = line
        if start is not None:
            ranges.append((path, start, previous))
    sized = [(sum(1 for n in uncovered[p] if a <= n <= b), p, a, b) for p, a, b in ranges]
    return sorted(sized, key=lambda item: (-item[0], item[1], item[2]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--exclusions', required=True)
    parser.add_argument('--plan', default='')
    parser.add_argument('--runs', default='')
    parser.add_argument('--design', default='rtl/cgn_top.f')
    parser.add_argument('--out', required=True)
    parser.add_argument('--models', nargs='*', default=None)
    parser.add_argument('--known-missed', default='')
    parser.add_argument('data', nargs='+')
    args = parser.parse_args()

    points, user = collect(args.data)
    rules = read_exclusions(args.exclusions)
    uncounted_rules = [rule for rule in rules if rule.selector == 'uncounted']
    uncounted = set()
    if uncounted_rules:
        directories = args.models if args.models is not None else model_dirs(args.out)
        uncounted = uncounted_points(directories)

    sources = sorted(os.path.normpath(os.path.join(root, name))
                     for root, _, files in os.walk('rtl') for name in files
                     if name.endswith('.sv'))

    # Per file line sets and branch points after exclusions
    by_file = defaultdict(list)
    for point in points:
        by_file[point.path].append(point)

    files = {}
    excluded = []
    uncovered = defaultdict(set)
    missed_branches = []
    for path in sources:
        with open(path, encoding='latin-1') as handle:
            text_lines = handle.read().split('\n')
        excluded_by = {}
        for rule in rules:
            for line in rule_lines(rule, path, text_lines):
                excluded_by.setdefault(line, rule)

        dropped = {}
        for point in by_file.get(path, []):
            if point.key in uncounted:
                rule = next((r for r in uncounted_rules if fnmatch.fnmatch(path, r.pattern)), None)
                if rule:
                    dropped[point.key] = rule

        line_count = defaultdict(int)
        dropped_lines = {}
        for point in by_file.get(path, []):
            for line in point.span:
                if point.key in dropped:
                    dropped_lines.setdefault(line, dropped[point.key])
                else:
                    line_count[line] = max(line_count[line], point.count)
        for line, rule in dropped_lines.items():
            if line not in line_count and line not in excluded_by:
                rule.lines_removed += 1
                excluded.append((path, line, 'line', rule.number))

        lines_total = lines_hit = 0
        for line, count in line_count.items():
            if line in excluded_by:
                excluded_by[line].lines_removed += 1
                excluded.append((path, line, 'line', excluded_by[line].number))
                continue
            lines_total += 1
            if count:
                lines_hit += 1
            else:
                uncovered[path].add(line)

        branch_total = branch_hit = 0
        for point in by_file.get(path, []):
            if point.kind != 'branch':
                continue
            if point.key in dropped:
                dropped[point.key].branches_removed += 1
                excluded.append((path, point.line, 'branch', dropped[point.key].number))
                continue
            if point.line in excluded_by:
                excluded_by[point.line].branches_removed += 1
                excluded.append((path, point.line, 'branch', excluded_by[point.line].number))
                continue
            branch_total += 1
            if point.count:
                branch_hit += 1
            else:
                missed_branches.append((path, point.line, point.comment))

        files[path] = (lines_hit, lines_total, branch_hit, branch_total)

    units = defaultdict(lambda: [0, 0, 0, 0])
    for path, values in files.items():
        for index, value in enumerate(values):
            units[unit_of(path)][index] += value
    total = [sum(v[i] for v in files.values()) for i in range(4)]
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])

    planned = plan_cover_points(args.plan)
    cover_rows = []
    for name in planned:
        if name not in user:
            cover_rows.append((name, '-', 'NOT BUILT'))
        else:
            cover_rows.append((name, str(user[name]), 'hit' if user[name] else 'MISSED'))
    extra = sorted(set(user) - set(planned))

    failures = []
    if line_pct < LINE_GOAL:
        failures.append(f'line coverage {line_pct:.1f} % is below {LINE_GOAL:.0f} %')
    if branch_pct < BRANCH_GOAL:
        failures.append(f'branch coverage {branch_pct:.1f} % is below {BRANCH_GOAL:.0f} %')
    design = set(expand_list(args.design))
    silent = [path for path in sources if path in design and files[path][1] == 0 and has_logic(path)]
    if silent:
        failures.append(f'{len(silent)} design files with logic were not simulated: ' + ', '.join(silent))
    known_missed = {}
    if args.known_missed and os.path.exists(args.known_missed):
        for text in open(args.known_missed):
            text = text.strip()
            if text and not text.startswith('#'):
                name, _, reason = text.partition(' ')
                known_missed[name] = reason.strip()
    cover_rows = [(name, count, f'{state} (known issue: {known_missed[name]})')
                  if state != 'hit' and name in known_missed else (name, count, state)
                  for name, count, state in cover_rows]
    open_points = [row[0] for row in cover_rows if row[2] != 'hit' and row[0] not in known_missed]
    if open_points:
        failures.append(f'{len(open_points)} cover points of the test plan not hit')

    # Text report
    out = []
    out.append('RTL coverage report')
    out.append('=' * 19)
    out.append('')
    if args.runs and os.path.exists(args.runs):
        out.append('Runs')
        out.append('----')
        with open(args.runs) as handle:
            out += [text.rstrip() for text in handle]
        out.append('')
    out.append('Total')
    out.append('-----')
    out.append(f'lines     {total[0]:6d} / {total[1]:6d}  {line_pct:6.1f} %   goal {LINE_GOAL:.0f} %')
    out.append(f'branches  {total[2]:6d} / {total[3]:6d}  {branch_pct:6.1f} %   goal {BRANCH_GOAL:.0f} %')
    out.append('')
    out.append('Units')
    out.append('-----')
    out.append(f'{"unit":<8} {"lines":>15} {"%":>7} {"branches":>15} {"%":>7}')
    for unit in sorted(units):
        lh, lt, bh, bt = units[unit]
        out.append(f'{unit:<8} {ratio(lh, lt)} {ratio(bh, bt)}')
    out.append('')
    out.append('Files')
    out.append('-----')
    out.append(f'{"file":<36} {"lines":>15} {"%":>7} {"branches":>15} {"%":>7}')
    for path in sources:
        lh, lt, bh, bt = files[path]
        if lt == 0 and bt == 0:
            if path not in design:
                note = 'not in the simulated design'
            elif has_logic(path):
                note = 'NOT SIMULATED'
            else:
                note = 'no coverage points'
            out.append(f'{path:<36} {note}')
            continue
        out.append(f'{path:<36} {ratio(lh, lt)} {ratio(bh, bt)}')
    out.append('')
    out.append('Exclusions')
    out.append('----------')
    pattern_width = max([len('file')] + [len(rule.pattern) for rule in rules])
    selector_width = max([len('selector')] + [len(rule.selector) for rule in rules])
    out.append(f'{"line":>4}  {"file":<{pattern_width}}  {"selector":<{selector_width}}  {"lines":>6} '
               f'{"branches":>8}  reason')
    for rule in rules:
        out.append(f'{rule.number:4d}  {rule.pattern:<{pattern_width}}  {rule.selector:<{selector_width}}  '
                   f'{rule.lines_removed:6d} {rule.branches_removed:8d}  {rule.reason}')
    out.append('')
    out.append('Cover points of the test plan')
    out.append('-----------------------------')
    for name, count, state in cover_rows:
        out.append(f'{name:<40} {count:>10}  {state}')
    if extra:
        out.append('')
        out.append('Cover points outside the test plan: ' + ', '.join(extra))
    out.append('')
    out.append(f'Largest uncovered areas (first {LARGEST_HOLES}, gaps up to two lines joined)')
    out.append('-' * 60)
    for size, path, first, last in holes(uncovered)[:LARGEST_HOLES]:
        out.append(f'{path}:{first}-{last}  {size} lines')
    out.append('')
    out.append('Result')
    out.append('------')
    out += failures or ['PASS']

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, 'report.txt'), 'w') as handle:
        handle.write('\n'.join(out) + '\n')
    with open(os.path.join(args.out, 'uncovered.txt'), 'w') as handle:
        for path in sorted(uncovered):
            for line in sorted(uncovered[path]):
                handle.write(f'line    {path}:{line}\n')
        for path, line, comment in sorted(missed_branches):
            handle.write(f'branch  {path}:{line} {comment}\n')

    with open(os.path.join(args.out, 'excluded.txt'), 'w') as handle:
        for path, line, kind, number in sorted(excluded):
            handle.write(f'{kind:<7} {path}:{line}  exclusion on line {number}\n')

    print('\n'.join(out))
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
