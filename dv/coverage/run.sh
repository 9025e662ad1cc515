#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/../.."

cores=$(nproc)
BUILD=${1:-${BUILD:-build}}
OUT=$BUILD/coverage
export VECTORS=${VECTORS:-$BUILD/vectors}
JOBS=${JOBS:-$((cores > 2 ? cores - 1 : 1))}
UNIT_JOBS=${UNIT_JOBS:-$JOBS}
SEED=${SEED:-1}
SIM_TIMEOUT=${SIM_TIMEOUT:-900}
TEST_LIST=${TEST_LIST:-dv/tests/top_tests.txt}
KNOWN_LIST=${KNOWN_LIST:-dv/tests/known_failing.txt}
KNOWN_MISSES=${KNOWN_MISSES:-dv/coverage/known_misses.txt}
MIN_LINE=${MIN_LINE:-90}
MIN_BRANCH=${MIN_BRANCH:-90}
DESIGN_LIST=rtl/rwb_pdcch_top.f
CONFIG=dv/coverage/coverage.vlt

# Every bench with a verilator options file runs, as in make test, and COVERAGE_UNITS picks a
# subset. The name differs from the Makefile's UNITS, which make passes down. The three slowest
# builds start first.
UNITS=${COVERAGE_UNITS:-}
if [ -z "$UNITS" ]; then
  UNITS=$(for file in dv/unit/*/verilator; do basename "$(dirname "$file")"; done |
    awk '{ print ($1 == "decode" || $1 == "construct" || $1 == "osd" ? 0 : 1), $1 }' |
    sort -s -k1,1n | cut -d' ' -f2 | xargs)
fi

fail() {
  echo "coverage: $*" >&2
  exit 1
}

start=$SECONDS

# SETUP
for tool in verilator verilator_coverage python3 timeout xargs; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
for file in "$TEST_LIST" "$DESIGN_LIST" "$CONFIG" "$KNOWN_MISSES" dv/coverage/summary.py \
  dv/tests/run_top.sh; do
  [ -f "$file" ] || fail "$file is missing"
done
[ -n "$UNITS" ] || fail "no unit bench to run"
for unit in $UNITS; do
  [ -f "dv/unit/$unit/$unit.f" ] || fail "dv/unit/$unit/$unit.f is missing"
done
[[ "$JOBS" =~ ^[1-9][0-9]*$ ]] || fail "JOBS must be a positive number, not $JOBS"
[[ "$UNIT_JOBS" =~ ^[1-9][0-9]*$ ]] || fail "UNIT_JOBS must be a positive number, not $UNIT_JOBS"

rm -rf "$OUT"
mkdir -p "$OUT/unit" "$OUT/data"

# UNIT BENCHES
# Each bench is built and run as one task, and the tasks run beside the top-level runner, so
# that the cores stay busy while it generates vectors and builds. A task leaves its exit code
# in sim.rc, or 125 when the bench does not build. A passing run of make test with coverage and
# the same stamp is taken over instead, and judged here as a run of this task.
unit_task() {
  local out=$1 unit=$2 seed=$3 rc=0
  local folder=$out/unit/$unit
  local options=() stamp earlier=$BUILD/unit/$unit
  mkdir -p "$folder"
  stamp=$(bash dv/tests/stamp.sh verilator "$unit" "$seed" "$SIM_TIMEOUT" "$CONFIG") || stamp=
  if [ -n "$stamp" ] && [ "$(cat "$earlier/verilator.stamp" 2> /dev/null)" = "$stamp" ] &&
    [ -s "$earlier/verilator.dat" ] && cp "$earlier/verilator.log" "$folder/sim.log" &&
    cp "$earlier/verilator.dat" "$out/data/unit_$unit.dat"; then
    echo "$earlier" > "$folder/reused"
    echo 0 > "$folder/sim.rc"
    return
  fi
  if [ -s "dv/unit/$unit/verilator" ]; then
    read -r -d '' -a options < "dv/unit/$unit/verilator" || true
  fi
  if ! verilator --binary --assert --timing --timescale 1ns/1ps --x-assign unique \
    --x-initial unique --coverage-line --coverage-user "$CONFIG" -j 1 "${options[@]}" \
    --top-module "tb_$unit" -f "dv/unit/$unit/$unit.f" -Mdir "$folder/obj" \
    > "$folder/build.log" 2>&1; then
    echo 125 > "$folder/sim.rc"
    return
  fi
  timeout "$SIM_TIMEOUT" "$folder/obj/Vtb_$unit" +unit_dir="$folder" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"$out/data/unit_$unit.dat" \
    > "$folder/sim.log" 2>&1 || rc=$?
  echo "$rc" > "$folder/sim.rc"
}
export -f unit_task
export SIM_TIMEOUT CONFIG BUILD

echo "coverage: ${UNITS// /, } in the background, $UNIT_JOBS at a time"
printf "%s $SEED\n" $UNITS > "$OUT/unit/jobs.txt"
xargs -P "$UNIT_JOBS" -L 1 bash -c 'unit_task "$0" "$1" "$2"' "$OUT" < "$OUT/unit/jobs.txt" \
  > "$OUT/unit/tasks.log" 2>&1 &
units_pid=$!

# TOP-LEVEL RUNS
# The top-level runner takes every test of the list in Verilator alone, by the
# rules of make test for verdicts and known failures. Only passing tests count.
echo "coverage: running the top-level tests, $JOBS jobs"
top_rc=0
SIM_BATCH=tools/sim_verilator.sh SECOND_SIMULATOR='' VERILATOR_COVERAGE=$CONFIG \
  VERILATOR_OBJ=$BUILD/verilator/tb_top_coverage VERILATOR_REUSE=$BUILD/top/verilator \
  TEST_LIST=$TEST_LIST KNOWN_LIST=$KNOWN_LIST BUILD=$OUT JOBS=$JOBS SIM_TIMEOUT=$SIM_TIMEOUT \
  bash dv/tests/run_top.sh > "$OUT/top.log" 2>&1 || top_rc=$?
top_seconds=$((SECONDS - start))
wait "$units_pid" || fail "the unit tasks stopped, see $OUT/unit/tasks.log"
echo "coverage: top-level tests took $top_seconds s, unit benches $((SECONDS - start)) s"

if [ "$top_rc" -ne 0 ]; then
  grep -E '^FAIL ' "$OUT/top.log" >&2 || tail -n 20 "$OUT/top.log" >&2
  fail "top-level tests failed, see $OUT/top.log"
fi
mapfile -t tests < <(sed -n 's/^PASS sim PASS \([^ ]*\) .*/\1/p' "$OUT/top.log")
[ "${#tests[@]}" -gt 0 ] || fail "no top-level test passed, see $OUT/top.log"
data=()
for name in "${tests[@]}"; do
  [ -s "$OUT/top/sim/$name.dat" ] || fail "no coverage data for $name"
  data+=("$OUT/top/sim/$name.dat")
done

# UNIT RESULTS
# A unit bench passes with exit 0, no error message and a count line with no
# failure.
failed=0
for unit in $UNITS; do
  log=$OUT/unit/$unit/sim.log
  rc=$(cat "$OUT/unit/$unit/sim.rc" 2> /dev/null || echo missing)
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" 2> /dev/null | tail -n 1 || true)
  if [ "$rc" = 125 ]; then
    tail -n 20 "$OUT/unit/$unit/build.log" >&2
    detail="does not build, see $OUT/unit/$unit/build.log"
  elif [ "$rc" != 0 ]; then
    detail="exit $rc, see $log"
  elif grep -q '%Error' "$log"; then
    detail="error message, see $log"
  elif ! [[ "$counts" =~ ^[1-9][0-9]*\ passed,\ 0\ failed ]]; then
    detail="no passing count line, see $log"
  elif [ ! -s "$OUT/data/unit_$unit.dat" ]; then
    detail="no coverage data"
  else
    echo "PASS unit $unit: $counts"
    data+=("$OUT/data/unit_$unit.dat")
    continue
  fi
  failed=$((failed + 1))
  echo "FAIL unit $unit: $detail"
done

[ "$failed" -eq 0 ] || fail "$failed runs failed, no summary written"

# MERGE AND REPORT
# verilator_coverage reads the source by the paths in the data, so it runs
# from the repository root. A minimum of 1 marks exactly the points never hit.
verilator_coverage --write "$OUT/coverage.dat" "${data[@]}" > "$OUT/merge.log" 2>&1 ||
  { cat "$OUT/merge.log" >&2; fail "merge failed"; }
verilator_coverage --annotate "$OUT/annotated" --annotate-all --annotate-min 1 --annotate-points \
  "$OUT/coverage.dat" > "$OUT/annotate.log" 2>&1 ||
  { cat "$OUT/annotate.log" >&2; fail "annotation failed"; }

# The summary exits 2 when a figure is under its limit or a cover point is missed, and
# writes its tables first.
summary_rc=0
python3 dv/coverage/summary.py "$OUT/coverage.dat" "$DESIGN_LIST" --misses "$OUT/misses.txt" \
  --min-line "$MIN_LINE" --min-branch "$MIN_BRANCH" --covers "$OUT/covers.txt" \
  --known-misses "$KNOWN_MISSES" > "$OUT/summary.tmp" || summary_rc=$?
[ "$summary_rc" -eq 0 ] || [ "$summary_rc" -eq 2 ] ||
  fail "cannot make the summary from $OUT/coverage.dat"
mv "$OUT/summary.tmp" "$OUT/summary.txt"

cat "$OUT/summary.txt"
echo
cat "$OUT/covers.txt"
echo
echo "coverage: ${#tests[@]} top-level tests and ${UNITS// /, } passed in $((SECONDS - start)) s"
reused_top=$(find "$OUT/top/sim" -name '*.reused' | wc -l)
reused_units=$(find "$OUT/unit" -name reused | wc -l)
echo "coverage: $reused_top top-level runs and $reused_units benches taken over from make test" \
  "with the same stamp"
echo "coverage: summary in $OUT/summary.txt, cover points in $OUT/covers.txt, points never hit in" \
  "$OUT/misses.txt, annotated source in $OUT/annotated"
[ "$summary_rc" -eq 0 ] || fail "under the limits or a cover point missed, see the FAIL lines above"
