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

# Unit testbenches that the Makefile builds with short loop unrolls
UNROLL_SHORT = os.environ.get("UNROLL_SHORT", "").split()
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


def sources_of(row):
    kind, name = row["test"].split(":", 1)
    if kind == "unit":
        sources = ["--unroll-count", "4"] if name in UNROLL_SHORT else []
        sources += ["-f", f"dv/unit/{name}/files.f"] + [str(p) for p in (ROOT / "dv/unit" / name).glob("*.cpp")]
        return sources, f"tb_cgn_{name}", []
    sources = ["+define+CGN_TB_CFG=cgn_pkg::CgnPnrCfg", "-f", "rtl/cgn_top.f", "-f", "dv/tb/files.f"]
    sources += [str(p) for p in (ROOT / "dv/model").glob("cgn_*.cpp")]
    return sources, "tb_top", [f"+test={name}", "+seed=1"]


# A build that fails leaves its outcome, and the run then has nothing to do
def build(row):
    work, problem = prepare(row)
    if not problem:
        sources, top, _ = sources_of(row)
        with open(work / "build.log", "w") as log:
            result = subprocess.run([VERILATOR, *VFLAGS, *sources, "--top-module", top, "-Mdir", "obj"], cwd=work,
                                    stdout=log, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            problem = "does not build"
    if problem:
        (work / "outcome.txt").write_text(problem + "\n")
    return problem


def run(row):
    work = WORK / row["id"]
    if (work / "outcome.txt").exists():
        return (work / "outcome.txt").read_text().strip()
    _, top, run_args = sources_of(row)

    # Output goes straight to the log, so a mutant run that prints without end cannot grow this process
    with open(work / "run.log", "w") as log:
        try:
            result = subprocess.run(["prlimit", f"--as={RUN_LIMIT_BYTES}", "--", f"obj/V{top}", "+verilator+seed+1",
                                     "+verilator+rand+reset+2", *run_args],
                                    cwd=work, stdout=log, stderr=subprocess.STDOUT, timeout=RUN_LIMIT_S)
            # A run ended by a signal (an allocation abort under the limit, a crash) was stopped by no check
            if result.returncode < 0:
                outcome = f"survived (ended by signal {-result.returncode})"
            else:
                outcome = "killed" if result.returncode != 0 else "survived"
        except subprocess.TimeoutExpired:
            outcome = "survived (wall-clock limit)"
    (work / "outcome.txt").write_text(outcome + "\n")
    return outcome


def record(row):
    build(row)
    return run(row)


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


# Modes: --list, --build and --run give make two targets per mutant, --report counts their outcomes, and
# without a mode every mutant is built and run here, MUTANT_JOBS at a time
def main():
    args = sys.argv[1:]
    mode = args.pop(0) if args and args[0].startswith("--") else None
    rows = load(TABLE)
    if mode in ("--build", "--run"):
        matches = [row for row in rows if row["id"] in args]
        if len(matches) != 1:
            print(f"no single mutant named {' '.join(args)}")
            return 1
        if mode == "--build":
            build(matches[0])
        else:
            run(matches[0])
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
