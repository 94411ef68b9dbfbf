#!/usr/bin/env python3
# =============================================================================
# run.py
# Apply each drawn mutant to a copy and run its test
# =============================================================================
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
WORK = ROOT / os.environ.get("BUILD", "build") / "mutants"
VERILATOR = os.environ.get("VERILATOR", "verilator")
VFLAGS = ["--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--assert", "-O2", "-j", "2",
          "--output-split-cfuncs", "500",
          "lint/verilator.vlt"]
RUN_LIMIT_S = 900

# Address-space limit of a mutant run. Unit testbenches need under 200 MB. The mtab testbench under M30
# allocates about 350 MB/s until an allocation fails, so without a limit it takes most of the machine.
RUN_LIMIT_BYTES = 2 << 30


def load(path):
    lines = [line for line in (path.read_text().splitlines() if path.exists() else []) if not line.startswith("#")]
    header = lines[0].split("\t") if lines else []
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def prepare(row):
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    for name in ("dv", "lint"):
        (work / name).symlink_to(ROOT / name)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return work, "line gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return work, None


def build_and_run(row):
    work, problem = prepare(row)
    if problem:
        return row, problem
    kind, name = row["test"].split(":", 1)
    if kind == "unit":
        sources = ["-f", f"dv/unit/{name}/files.f"] + [str(p) for p in (ROOT / "dv/unit" / name).glob("*.cpp")]
        top, run_args = f"tb_cgn_{name}", []
    else:
        sources = ["+define+CGN_TB_CFG=cgn_pkg::CgnPnrCfg", "-f", "rtl/cgn_top.f", "-f", "dv/tb/files.f"]
        sources += [str(p) for p in (ROOT / "dv/model").glob("cgn_*.cpp")]
        top, run_args = "tb_top", [f"+test={name}", "+seed=1"]
    with open(work / "build.log", "w") as log:
        build = subprocess.run([VERILATOR, *VFLAGS, *sources, "--top-module", top, "-Mdir", "obj"], cwd=work,
                               stdout=log, stderr=subprocess.STDOUT)
    if build.returncode != 0:
        return row, "does not build"

    # Output goes straight to the log, so a mutant run that prints without end cannot grow this process
    with open(work / "run.log", "w") as log:
        try:
            result = subprocess.run(["prlimit", f"--as={RUN_LIMIT_BYTES}", "--", f"obj/V{top}", "+verilator+seed+1",
                                     "+verilator+rand+reset+2", *run_args],
                                    cwd=work, stdout=log, stderr=subprocess.STDOUT, timeout=RUN_LIMIT_S)
        except subprocess.TimeoutExpired:
            return row, "survived (wall-clock limit)"
    # A run ended by a signal (an allocation abort under the limit, a crash) was stopped by no check
    if result.returncode < 0:
        return row, f"survived (ended by signal {-result.returncode})"
    return row, "killed" if result.returncode != 0 else "survived"


def record(row):
    row, outcome = build_and_run(row)
    (WORK / row["id"] / "outcome.txt").write_text(outcome + "\n")
    return row, outcome


def report(rows):
    waived = {row["id"]: row["reason"] for row in load(WAIVERS)}
    outcomes = []
    for row in rows:
        path = WORK / row["id"] / "outcome.txt"
        outcome = path.read_text().strip() if path.exists() else "no outcome"
        outcomes.append((row, outcome))
        print(f"{row['id']}  {row['unit']:6} {row['file']}:{row['line']}  {row['operator']:10} "
              f"{row['test']:12} {outcome}", flush=True)
    killed = sum(1 for _, outcome in outcomes if outcome == "killed")
    skipped = sum(1 for _, outcome in outcomes if outcome in ("line gone", "does not build", "no outcome"))
    failed = [row["id"] for row, outcome in outcomes if outcome.startswith("survived") and row["id"] not in waived]
    for row, outcome in outcomes:
        if outcome.startswith("survived") and row["id"] in waived:
            print(f"{row['id']} waived: {waived[row['id']]}")
    waived_count = sum(1 for row, outcome in outcomes if outcome.startswith("survived") and row["id"] in waived)
    print(f"{killed + waived_count} passed, {len(failed)} failed, {skipped} skipped")
    return 1 if failed or skipped else 0


# Modes: --list and --one give make one target per mutant, --report counts their outcomes, and
# without a mode every mutant runs here, MUTANT_JOBS at a time
def main():
    args = sys.argv[1:]
    mode = args.pop(0) if args and args[0].startswith("--") else None
    rows = load(TABLE)
    if mode == "--one":
        matches = [row for row in rows if row["id"] in args]
        if len(matches) != 1:
            print(f"no single mutant named {' '.join(args)}")
            return 1
        record(matches[0])
        return 0
    units = set(args)
    rows = [row for row in rows if not units or row["unit"] in units]
    if mode == "--list":
        print(" ".join(row["id"] for row in rows))
        return 0
    if mode == "--report":
        return report(rows)
    if mode is not None:
        print(f"unknown mode {mode}")
        return 2
    jobs = int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        list(pool.map(record, rows))
    return report(rows)


if __name__ == "__main__":
    sys.exit(main())
