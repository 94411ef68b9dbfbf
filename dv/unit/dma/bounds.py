#!/usr/bin/env python3
# =============================================================================
# bounds.py
# Runs the cgn_dma bound cases, one simulation each
# =============================================================================
import pathlib
import re
import subprocess
import sys

DUT = "tb_cgn_dma_bounds.u_dut."
# Result lanes of CgnDefaultCfg
LANES = 2

# Case, assertion that must fire (none for a run that must pass), other assertions the same breach trips
CASES = [
    ("desc_top",    None,                             []),
    ("desc_past",   "a_desc_top",                     []),
    ("smp_top",     None,                             []),
    ("smp_past",    "a_smp_top",                      []),
    ("load_top",    None,                             []),
    ("load_past",   "a_load_top",                     []),
    ("prm_top",     None,                             []),
    ("prm_past",    "a_prm_top",                      []),
    ("wgt_top",     None,                             []),
    ("wgt_past",    "a_wgt_top",                      []),
    ("cpl_top",     None,                             []),
    ("cpl_past",    "a_cpl_top",                      []),
] + [
    case for lane in range(LANES) for case in (
        (f"res{lane}_top",  None,                           []),
        (f"res{lane}_past", f"g_res_top[{lane}].a_res_top", []),
    )
] + [
    ("reads_max",   None,                             []),
    ("reads_extra", "a_reads_bound",                  ["a_r_known"]),
    ("load_max",    None,                             []),
    ("load_extra",  "a_load_bound",                   ["a_reads_bound", "g_check[4].a_r_expected",
                                                       "g_rd[4].g_buf.u_rbuf.a_free_bound"]),
    ("free_full",   None,                             []),
    ("free_extra",  "g_rd[2].g_buf.u_rbuf.a_free_bound", ["g_check[2].a_r_expected"]),
    ("alloc_max",   None,                             []),
    ("alloc_extra", "u_tile.a_alloc_bound",           ["a_wgt_beats", "u_tile.a_fill_owned"]),
]

FIRED = re.compile(r"Assertion failed in (\S+): 'assert' failed")
CLOSING = re.compile(r"^(\d+) passed, (\d+) failed")


def judge(name, expected, companions, rc, text):
    fired = sorted(set(FIRED.findall(text)))
    closing = [m for m in (CLOSING.match(line) for line in text.splitlines()) if m]
    finished = f"case {name} done" in text and closing and int(closing[-1].group(2)) == 0 \
        and int(closing[-1].group(1)) > 0
    if expected is None:
        if fired:
            return False, "assertion fired: " + ", ".join(fired)
        if rc != 0 or not finished:
            return False, f"exit {rc}, testbench checks did not all pass"
        return True, f"no assertion, {closing[-1].group(1)} checks"
    want = DUT + expected
    allowed = {want} | {DUT + c for c in companions}
    if want not in fired:
        return False, f"{expected} not reported" + (" (fired: " + ", ".join(fired) + ")" if fired else "")
    stray = [a for a in fired if a not in allowed]
    if stray:
        return False, "unexpected assertion: " + ", ".join(stray)
    if not finished:
        return False, "testbench did not finish the case"
    others = [a[len(DUT):] for a in fired if a != want]
    return True, f"{expected} fired" + (" with " + ", ".join(others) if others else "")


def main():
    binary = pathlib.Path(sys.argv[1])
    logs = pathlib.Path(sys.argv[2])
    plusargs = sys.argv[3:]
    logs.mkdir(parents=True, exist_ok=True)
    passed = failed = 0
    for name, expected, companions in CASES:
        args = [str(binary), f"+case={name}"] + plusargs
        # A fired assertion stops the run at once by default, so a breach case lets every assertion report
        if expected is not None:
            args.append("+verilator+error+limit+10000")
        try:
            run = subprocess.run(args, capture_output=True, text=True, errors="replace", timeout=120)
            rc, text = run.returncode, run.stdout + run.stderr
        except subprocess.TimeoutExpired:
            rc, text = -1, "timeout\n"
        (logs / f"{name}.log").write_text(text)
        ok, why = judge(name, expected, companions, rc, text)
        print(f"{name:12s} {'pass' if ok else 'FAIL'}  {why}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
