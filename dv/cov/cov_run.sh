#!/usr/bin/env bash
# =============================================================================
# cov_run.sh
# Coverage builds, runs, merge and report
# =============================================================================

set -u
cd "$(dirname "$0")/../.."
ROOT=$(pwd)

VERILATOR=${VERILATOR:-/usr/local/bin/verilator}
VCOV=${VCOV:-$(dirname "$(command -v "$VERILATOR")")/verilator_coverage}
PYTHON=${PYTHON:-python3}
COV=${COV_DIR:-build/cov}
VLT=${VLT:-lint/verilator.vlt}
RTL_F=${RTL_F:-rtl/cgn_top.f}
SEED=${SEED:-1}
TOP_TESTS_SMALL=${TOP_TESTS_SMALL:-smoke}
TOP_TESTS_DEFAULT=${TOP_TESTS_DEFAULT:-}
RUN_TIMEOUT=${COV_RUN_TIMEOUT:-1800}
BUILD_JOBS=${COV_BUILD_JOBS:-2}
BUILD_THREADS=${COV_BUILD_THREADS:-4}
RUN_JOBS=${COV_RUN_JOBS:-6}

# Coverage counters make some evaluation functions very large, and GCC takes over half an hour on them
# unless Verilator splits them, so functions are split into small pieces
VFLAGS=(--binary --timing -Wall -Wno-fatal --assert -O2 -j "$BUILD_THREADS" --coverage-line --coverage-user --output-split-cfuncs 500 -Werror-IMPLICIT)
VRUN=(+verilator+rand+reset+2 "+verilator+seed+$SEED")

mkdir -p "$COV/data"
rm -f "$COV"/data/*.dat "$COV/runs.txt"
COV=$(cd "$COV" && pwd)

# Builds, runs and the report all read one copy of the sources, because the
# tree can change while the builds run.
SRC=$COV/src
rm -rf "$SRC"
mkdir -p "$SRC"
for dir in rtl dv lint include; do
  [ -e "$dir" ] && cp -a "$dir" "$SRC/"
done
cd "$SRC"

# -----------------------------------------------------------------------------
# Build list
# -----------------------------------------------------------------------------

# Expand a file list, following nested -f lists, one source per line
expand_list() {
  local line
  while read -r line || [ -n "$line" ]; do
    case "$line" in
      -f\ *) expand_list < "${line#-f }" ;;
      -*|'') ;;
      *) echo "$line" ;;
    esac
  done
}

# Bind files of the modules present in the build
bind_files() {
  local bind target
  for bind in dv/cov/cgn_cov_*.sv; do
    [ -e "$bind" ] || continue
    target=$(basename "$bind" .sv)
    target=cgn_${target#cgn_cov_}
    if grep -q "/$target\.sv$"; then echo "$bind"; fi < <(cat "$@" | expand_list)
  done
}

# One line per build: name, top module, file lists
: > "$COV/builds.txt"
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  for list in "$dir"files.f "$dir"*_files.f; do
    [ -e "$list" ] || continue
    name=$unit
    case "$list" in *_files.f) name=$(basename "$list" _files.f) ;; esac
    echo "$name tb_cgn_$name $list" >> "$COV/builds.txt"
  done
done
if [ -e dv/tb/files.f ]; then
  echo "top_small tb_top $RTL_F dv/tb/files.f +define+CGN_TB_CFG=cgn_pkg::CgnPnrCfg" >> "$COV/builds.txt"
  if [ -n "$TOP_TESTS_DEFAULT" ]; then
    echo "top_default tb_top $RTL_F dv/tb/files.f" >> "$COV/builds.txt"
  fi
fi

# -----------------------------------------------------------------------------
# Builds, at most two at a time
# -----------------------------------------------------------------------------

build_one() {
  local name=$1 top=$2
  shift 2
  local lists=() defines=() arg
  for arg in "$@"; do
    case "$arg" in
      +define+*) defines+=("$arg") ;;
      *) lists+=("$arg") ;;
    esac
  done
  local mdir=$COV/$name
  local sources=()
  for arg in "${lists[@]}"; do sources+=(-f "$arg"); done
  mapfile -t binds < <(bind_files "${lists[@]}")
  local models=()
  if [ "$top" = tb_top ]; then
    models=(dv/model/cgn_*.cpp -CFLAGS -O2)
  fi
  mkdir -p "$mdir"
  nice -n 10 "$VERILATOR" "${VFLAGS[@]}" "$VLT" "${defines[@]}" "${sources[@]}" "${binds[@]}" \
    "${models[@]}" --top-module "$top" -Mdir "$mdir" > "$mdir/build.log" 2>&1
  echo $? > "$mdir/build.rc"
  echo "built $name: rc $(cat "$mdir/build.rc"), binds: ${binds[*]:-none}"
}
export -f build_one bind_files expand_list
export VERILATOR VLT COV SRC
export VFLAGS_TEXT="${VFLAGS[*]}"

while read -r line; do
  echo "$line"
done < "$COV/builds.txt" | xargs -P "$BUILD_JOBS" -L 1 bash -c 'VFLAGS=($VFLAGS_TEXT); build_one "$@"' _

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

run_one() {
  local label=$1 binary=$2
  shift 2
  local log=$COV/data/$label.log
  timeout "$RUN_TIMEOUT" "$binary" "${VRUN[@]}" "$@" "+verilator+coverage+file+$COV/data/$label.dat" \
    > "$log" 2>&1
  local rc=$?
  local result
  result=$(grep -E "passed, [0-9]+ failed" "$log" | tail -1)
  local data=no
  [ -s "$COV/data/$label.dat" ] && data=yes
  printf '%-22s rc %-3s data %-3s %s\n' "$label" "$rc" "$data" "${result:-no result line}" \
    | tee -a "$COV/runs.txt"
}
export -f run_one
export RUN_TIMEOUT VRUN_TEXT="${VRUN[*]}"

# One line per run: label, binary, arguments
: > "$COV/run_list.txt"
while read -r name top _; do
  binary=$COV/$name/V$top
  if [ "$(cat "$COV/$name/build.rc" 2> /dev/null)" != 0 ] || [ ! -x "$binary" ]; then
    printf '%-22s build failed, see %s\n' "$name" "$COV/$name/build.log" | tee -a "$COV/runs.txt"
    continue
  fi
  case "$name" in
    top_small)
      for test in $TOP_TESTS_SMALL; do
        echo "small_$test $binary +seed=$SEED +test=$test" >> "$COV/run_list.txt"
      done ;;
    top_default)
      for test in $TOP_TESTS_DEFAULT; do
        echo "default_$test $binary +seed=$SEED +test=$test" >> "$COV/run_list.txt"
      done ;;
    *)
      echo "unit_$name $binary" >> "$COV/run_list.txt" ;;
  esac
done < "$COV/builds.txt"

# Runs side by side; a run is broken when it fails or writes no data
xargs -P "$RUN_JOBS" -L 1 bash -c 'VRUN=($VRUN_TEXT); run_one "$@"' _ < "$COV/run_list.txt"
broken=0
grep -q "build failed" "$COV/runs.txt" && broken=1
awk '$3 != "0" || $5 != "yes" { bad = 1 } END { exit !bad }' \
  <(grep -v "build failed" "$COV/runs.txt") && broken=1

top_built=0
for name in top_small top_default; do
  [ "$(cat "$COV/$name/build.rc" 2> /dev/null)" = 0 ] && top_built=1
done
if [ "$top_built" = 0 ]; then
  echo "The top-level testbench did not build, so the totals come from the unit testbenches only." \
    | tee -a "$COV/runs.txt"
fi

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

shopt -s nullglob
data=("$COV"/data/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no coverage data was written" >&2
  exit 1
fi
"$VCOV" --write "$COV/merged.dat" "${data[@]}" > "$COV/merge.log" 2>&1 || { cat "$COV/merge.log"; exit 1; }
"$VCOV" --write-info "$COV/merged.info" "$COV/merged.dat" >> "$COV/merge.log" 2>&1

"$PYTHON" dv/cov/cov_report.py --exclusions dv/cov/exclusions.txt --plan "$ROOT/doc/test_plan.rst" \
  --runs "$COV/runs.txt" --known-missed dv/cov/known_missed.txt --out "$COV" "$COV/merged.dat" > /dev/null
status=$?
cat "$COV/report.txt"
if [ "$broken" != 0 ]; then
  echo "coverage: a build or a run failed, see $COV/runs.txt"
  exit 1
fi
exit $status
