#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/../.."

BUILD=${1:-${BUILD:-build}}
OUT=$BUILD/coverage
JOBS=${JOBS:-3}
SEED=${SEED:-1}
SIM_TIMEOUT=${SIM_TIMEOUT:-900}
TEST_LIST=${TEST_LIST:-dv/tests/top_tests.txt}
KNOWN_LIST=${KNOWN_LIST:-dv/tests/known_failing.txt}
UNITS=${UNITS:-construct decode soft_buffer sort osd otab lib bfm}
DESIGN_LIST=rtl/rwb_pdcch_top.f
CONFIG=dv/coverage/coverage.vlt

VERILATOR_COVERAGE_BUILD=(verilator --binary --assert --timing --timescale 1ns/1ps
  --x-assign unique --x-initial unique --coverage-line -j "$JOBS" "$CONFIG")

fail() {
  echo "coverage: $*" >&2
  exit 1
}

start=$SECONDS

# SETUP
for tool in verilator verilator_coverage python3 timeout xargs; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done
for file in "$TEST_LIST" "$DESIGN_LIST" "$CONFIG" dv/coverage/summary.py dv/tests/run_top.sh; do
  [ -f "$file" ] || fail "$file is missing"
done
for unit in $UNITS; do
  [ -f "dv/unit/$unit/$unit.f" ] || fail "dv/unit/$unit/$unit.f is missing"
done
[[ "$JOBS" =~ ^[1-9][0-9]*$ ]] || fail "JOBS must be a positive number, not $JOBS"

rm -rf "$OUT"
mkdir -p "$OUT/unit" "$OUT/data"

# TOP-LEVEL RUNS
# The top-level runner takes every test of the list in Verilator alone, by the
# rules of make test for verdicts and known failures. Only passing tests count.
echo "coverage: running the top-level tests, $JOBS jobs"
if ! SIM_BATCH=tools/sim_verilator.sh SECOND_SIMULATOR='' VERILATOR_COVERAGE=$CONFIG \
  TEST_LIST=$TEST_LIST KNOWN_LIST=$KNOWN_LIST BUILD=$OUT JOBS=$JOBS SIM_TIMEOUT=$SIM_TIMEOUT \
  bash dv/tests/run_top.sh > "$OUT/top.log" 2>&1; then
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

# BUILDS
build() {
  local list=$1 top=$2 folder=$3
  shift 3
  if ! "${VERILATOR_COVERAGE_BUILD[@]}" "$@" --top-module "$top" -f "$list" -Mdir "$folder/obj" \
    > "$folder/build.log" 2>&1; then
    tail -n 40 "$folder/build.log" >&2
    fail "$top does not build, see $folder/build.log"
  fi
}

for unit in $UNITS; do
  echo "coverage: building tb_$unit"
  mkdir -p "$OUT/unit/$unit"
  options=()
  if [ -f "dv/unit/$unit/verilator" ]; then read -r -d '' -a options < "dv/unit/$unit/verilator" || true; fi
  build "dv/unit/$unit/$unit.f" "tb_$unit" "$OUT/unit/$unit" "${options[@]}"
done

# UNIT RUNS
# Each bench writes its vector files into its own folder of this build.
run_unit() {
  local out=$1 unit=$2 seed=$3 rc=0
  local folder=$out/unit/$unit
  timeout "$SIM_TIMEOUT" "$folder/obj/Vtb_$unit" +unit_dir="$folder" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+coverage+file+"$out/data/unit_$unit.dat" \
    > "$folder/sim.log" 2>&1 || rc=$?
  echo "$rc" > "$folder/sim.rc"
}
export -f run_unit
export SIM_TIMEOUT

echo "coverage: running the unit benches"
printf "%s $SEED\n" $UNITS > "$OUT/unit/jobs.txt"
xargs -P "$JOBS" -L 1 bash -c 'run_unit "$0" "$1" "$2"' "$OUT" < "$OUT/unit/jobs.txt"

# RESULTS
# A unit bench passes with exit 0, no error message and a count line with no
# failure.
failed=0
for unit in $UNITS; do
  log=$OUT/unit/$unit/sim.log
  rc=$(cat "$OUT/unit/$unit/sim.rc" 2> /dev/null || echo missing)
  counts=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1 || true)
  if [ "$rc" != 0 ]; then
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
python3 dv/coverage/summary.py "$OUT/coverage.dat" "$DESIGN_LIST" --misses "$OUT/misses.txt" \
  > "$OUT/summary.tmp" ||
  fail "cannot make the summary from $OUT/coverage.dat"
mv "$OUT/summary.tmp" "$OUT/summary.txt"

cat "$OUT/summary.txt"
echo "coverage: ${#tests[@]} top-level tests and ${UNITS// /, } passed in $((SECONDS - start)) s"
echo "coverage: summary in $OUT/summary.txt, points never hit in $OUT/misses.txt, annotated source in $OUT/annotated"
