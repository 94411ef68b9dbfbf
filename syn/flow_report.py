#!/usr/bin/env python3
# =============================================================================
# flow_report.py
# Checked summary of flow reports per unit
# =============================================================================

import argparse
import os
import re
import sys

FLOW_STAGES = ("1_synth", "2_floorplan", "3_place", "4_cts", "5_1_grt", "5_route", "6_final")
STAGE_LABELS = {"1_synth": "synthesis", "2_floorplan": "floorplan", "4_cts": "cts", "5_1_grt": "grt",
                "5_route": "route", "6_final": "final"}
ROUTE_STAGES = ("5_route", "6_final")
TREE_STAGES = ("4_cts", "5_1_grt")
BUFFERED_STAGES = ("1_synth", "2_floorplan")
FINAL_STAGE = "6_final"

# Timing is checked from clock tree synthesis on, with propagated clocks and a
# buffered reset net
CHECKED_STAGES = ("4_cts", "5_1_grt", "5_route", "6_final")

SLACK_FIELDS = ("Recovery", "Removal", "Setup, data", "Setup, internal", "Setup, buffered", "Hold, data")
SUMMARY_LINES = [
    (re.compile(r"(Design|Stage|Reset port)\s+(\S+)$"), "text"),
    (re.compile(r"(Standard cells|Registers|Macros|Signal nets|Unrouted nets)\s+(\d+)$"), "int"),
    (re.compile(r"(Cell area|Macro area)\s+([\d.]+) um2$"), "float"),
    (re.compile(r"  (Setup, failing ends)\s+(\d+)$"), "int"),
    (re.compile(r"  (" + "|".join(SLACK_FIELDS) + r")\s+"
                r"(none|-?[\d.]+ ps  levels\s+\d+  \S+ -> \S+)$"), "slack"),
    (re.compile(r"  (Clock, registers|Clock, macros)\s+(none|-?[\d.]+ to\s+-?[\d.]+) ?(?:ps)?$"), "range"),
]
HEADER_FIELDS = ("Design", "Stage", "Standard cells", "Registers", "Macros", "Cell area", "Macro area",
                 "Reset port")
ROUTE_FIELDS = ("Signal nets", "Unrouted nets")
CORNER_FIELDS = ("Recovery", "Removal", "Setup, data", "Hold, data", "Setup, failing ends")
CLOCK_FIELDS = ("Clock, registers", "Clock, macros")
CORNERS = ("WC", "BC")

# Checked fields, their name in a failure, and the header field that makes a
# missing path ("none") a failure unless it is 0 or none
CHECKS = (("Setup, data", "setup", "Registers"), ("Hold, data", "hold", "Registers"),
          ("Recovery", "recovery", "Reset port"), ("Removal", "removal", "Reset port"))

DRC_LINES = re.compile(r"(violation type: .+|\s+(srcs|bbox|congestion|comment|type)\b.*|)$")


class ReportError(Exception):
    pass


class Slack:
    def __init__(self, text):
        value, path = re.match(r"(-?[\d.]+) ps  levels\s+\d+  (.+)$", text).groups()
        self.value = float(value)
        self.path = path

    # A slack printed as -0.0 was negative before rounding
    def negative(self):
        return self.value < 0 or str(self.value).startswith("-")


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return handle.read().splitlines()


# -----------------------------------------------------------------------------
# Parsers
# -----------------------------------------------------------------------------
def parse_summary(path):
    fields = {}
    section = fields
    for number, line in enumerate(read_lines(path), 1):
        if not line:
            continue
        corner = re.match(r"Corner (\w+)$", line)
        if corner:
            section = fields.setdefault(corner.group(1), {})
            continue
        for pattern, kind in SUMMARY_LINES:
            match = pattern.match(line)
            if match:
                name, value = match.groups()
                if kind == "int":
                    value = int(value)
                elif kind == "float":
                    value = float(value)
                elif kind == "range" and value != "none":
                    value = tuple(float(part) for part in value.split(" to "))
                elif kind == "slack" and value != "none":
                    value = Slack(value)
                section[name] = value
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")

    required = HEADER_FIELDS + (ROUTE_FIELDS if fields.get("Stage") in ROUTE_STAGES else ())
    for name in required:
        if name not in fields:
            raise ReportError(f"{path}: no '{name}' line")
    for corner in CORNERS:
        if corner not in fields:
            raise ReportError(f"{path}: no 'Corner {corner}' section")
        required = CORNER_FIELDS + (("Setup, buffered",) if fields["Stage"] in BUFFERED_STAGES else ())
        required += CLOCK_FIELDS if fields["Stage"] in TREE_STAGES else ()
        for name in required:
            if name not in fields[corner]:
                raise ReportError(f"{path}: corner {corner} has no '{name}' line")
    return fields


def parse_synth_stat(path, unit):
    cells = area = None
    for line in read_lines(path):
        match = re.match(r"\s+(\d+)\s+[\d.E+-]+ cells$", line)
        if match and cells is None:
            cells = int(match.group(1))
        match = re.match(r"\s+Chip area for (?:top )?module '\\?(\S+)': ([\d.]+)$", line)
        if match and match.group(1) == unit:
            area = float(match.group(2))
    if cells is None or area is None:
        raise ReportError(f"{path}: no cell count or chip area of {unit}")
    return {"cells": cells, "area": area}


def count_drc(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if not DRC_LINES.match(line):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        count += line.startswith("violation type:")
    return count


# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# Stages after the stop stage belong to an earlier run and are left out
def unit_report(run_dir, unit, stop=None):
    results = os.path.join(run_dir, "results", "asap7", unit, "base")
    reports = os.path.join(run_dir, "reports", "asap7", unit, "base")
    report = {"unit": unit, "synth": None, "stages": {}, "drc": None, "reached": None, "errors": []}
    stages = FLOW_STAGES[:FLOW_STAGES.index(stop) + 1] if stop else FLOW_STAGES
    present = [stage for stage in stages if os.path.isfile(os.path.join(results, f"{stage}.odb"))]
    if "1_synth" not in present:
        report["errors"].append(f"{run_dir}: no synthesis result of {unit}")
        return report
    report["reached"] = present[-1]

    try:
        report["synth"] = parse_synth_stat(os.path.join(reports, "synth_stat.txt"), unit)
    except ReportError as error:
        report["errors"].append(str(error))
    for stage in present:
        if stage not in STAGE_LABELS or (stage == "5_route" and FINAL_STAGE in present):
            continue
        try:
            report["stages"][stage] = parse_summary(os.path.join(run_dir, f"{unit}_{stage}.rpt"))
        except ReportError as error:
            report["errors"].append(str(error))
    if set(present) & set(ROUTE_STAGES):
        try:
            report["drc"] = count_drc(os.path.join(reports, "5_route_drc.rpt"))
        except ReportError as error:
            report["errors"].append(str(error))
    return report


def layout_failures(report):
    failures = list(report["errors"])
    if report["reached"] is None:
        return failures
    if report["reached"] != FINAL_STAGE:
        failures.append(f"did not reach {FINAL_STAGE}, stopped at {report['reached']}")

    stage = report["reached"]
    fields = report["stages"].get(stage)
    if fields and stage in CHECKED_STAGES:
        for corner in CORNERS:
            for field, name, guard in CHECKS:
                value = fields[corner][field]
                if value == "none":
                    if fields[guard] not in (0, "none"):
                        failures.append(f"no {name} path at {corner} in {stage}")
                elif value.negative():
                    failures.append(f"{name} slack {value.value:+.1f} ps at {corner} in {stage}, {value.path}")
    if fields and stage in ROUTE_STAGES and fields["Unrouted nets"] > 0:
        failures.append(f"unrouted nets in {stage}: {fields['Unrouted nets']}")
    if report["drc"]:
        failures.append(f"DRC violations in 5_route_drc.rpt: {report['drc']}")
    return failures


# -----------------------------------------------------------------------------
# Printing
# -----------------------------------------------------------------------------
def slack(value):
    return "none" if value == "none" else f"{value.value:+,.0f}"


def arrival(value):
    return "none" if value == "none" else f"{value[0]:,.0f} to {value[1]:,.0f} ps"


def print_unit(report):
    synth = report["synth"]
    if synth:
        print(f"{report['unit']}: synthesis {synth['cells']} cells, {synth['area']:.1f} um2")
    if not report["stages"]:
        return

    columns = ["Stage", "Cells", "Flops", "Macros", "Area (um2)"]
    columns += [f"{check} {corner}" for corner in CORNERS for check in ("Setup", "Hold", "Recovery", "Removal")]
    routed = any(stage in ROUTE_STAGES for stage in report["stages"])
    columns += ["DRC", "Unrouted"] if routed else []
    rows = []
    notes = []
    for stage, fields in report["stages"].items():
        row = [STAGE_LABELS[stage], f"{fields['Standard cells']:,}", f"{fields['Registers']:,}",
               f"{fields['Macros']}", f"{fields['Cell area'] + fields['Macro area']:,.1f}"]
        for corner in CORNERS:
            row += [slack(fields[corner][field]) for field, _, _ in CHECKS]
        if routed:
            route_stage = stage in ROUTE_STAGES
            row += [f"{report['drc']}" if route_stage and report["drc"] is not None else "",
                    f"{fields['Unrouted nets']}" if route_stage else ""]
        rows.append(row)

        extras = []
        for corner in CORNERS:
            if "Setup, buffered" in fields[corner]:
                extras.append(f"{corner} setup buffered {slack(fields[corner]['Setup, buffered'])} ps")
            for field, name in (("Clock, registers", "registers"), ("Clock, macros", "macros")):
                if field in fields[corner]:
                    extras.append(f"{corner} clock {name} {arrival(fields[corner][field])}")
        if extras:
            notes.append(f"  {STAGE_LABELS[stage]:10s} " + ", ".join(extras))

    widths = [max(len(column), *(len(row[index]) for row in rows)) for index, column in enumerate(columns)]
    print("| " + " | ".join(column.ljust(width) for column, width in zip(columns, widths)) + " |")
    print("|" + "|".join("-" * (width + 1) + ("-" if index == 0 else ":")
                         for index, width in enumerate(widths)) + "|")
    for row in rows:
        cells = [row[0].ljust(widths[0])] + [cell.rjust(width) for cell, width in zip(row[1:], widths[1:])]
        print("| " + " | ".join(cells) + " |")
    for note in notes:
        print(note)


def print_table(reports):
    print("| Unit | Cells | Flops | Macros | Worst setup slack, WC (ps) | Failing ends | Buffered (ps) | Target |")
    print("|------|------:|------:|-------:|---------------------------:|-------------:|--------------:|--------|")
    for report in reports:
        stage = report["stages"]["1_synth"]
        print(f"| {report['unit']} | {stage['Standard cells']:,} | {stage['Registers']:,} | "
              f"{stage['Macros']} | {slack(stage['WC']['Setup, data'])} | "
              f"{stage['WC']['Setup, failing ends']} | {slack(stage['WC']['Setup, buffered'])} | "
              f"`make synth-{report['unit']}` |")


def unit_name(run_dir):
    return os.path.basename(os.path.normpath(run_dir))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="*", help="run directories, each named after its unit")
    parser.add_argument("--table", action="store_true", help="one synthesis line per run")
    parser.add_argument("--layout", action="store_true", help="judge each run as a release layout")
    parser.add_argument("--stop", choices=FLOW_STAGES, help="last stage the run was asked to reach")
    parser.add_argument("--block", action="append", default=[], help="run of a block, judged as a layout")
    parser.add_argument("--summary", help="only check that one stage summary is complete")
    args = parser.parse_args()

    if args.summary:
        try:
            parse_summary(args.summary)
        except ReportError as error:
            sys.exit(f"flow_report: {error}")
        return

    reports = [unit_report(run, unit_name(run), args.stop) for run in args.runs]
    if args.table:
        errors = [error for report in reports for error in report["errors"]]
        if errors:
            sys.exit("\n".join(f"flow_report: {error}" for error in errors))
        print_table(reports)
        return

    failed = False
    for report in reports:
        print_unit(report)
        if args.layout:
            failures = layout_failures(report)
            verdict = f"layout {'FAIL' if failures else 'PASS'} at {report['reached']}"
        else:
            failures = report["errors"]
            verdict = f"synthesis {'FAIL' if failures else 'reports complete'}, slack not checked"
        for failure in failures:
            print(f"{report['unit']}: FAIL {failure}")
        print(f"{report['unit']}: {verdict}")
        failed |= bool(failures)

    for run in args.block:
        report = unit_report(run, unit_name(run))
        failures = layout_failures(report)
        for failure in failures:
            print(f"{report['unit']} (block): FAIL {failure}")
        print(f"{report['unit']} (block): layout {'FAIL' if failures else 'PASS'} at {report['reached']}")
        failed |= bool(failures)

    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
