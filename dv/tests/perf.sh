#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
OUT=$BUILD/perf
mkdir -p "$OUT"

# CANDIDATE
# The decode bench times one N=512, K=164 candidate from the decoder's start
# to its verdict.
make --no-print-directory unit-decode BUILD="$OUT" > "$OUT/decode.log" 2>&1 ||
  { tail -n 20 "$OUT/decode.log"; echo "perf: decode bench failed" >&2; exit 1; }
candidate=$(grep -ho 'PERF candidate_cycles=[0-9]*' "$OUT"/unit/decode/sim.log | head -n 1 | cut -d= -f2)
[ -n "$candidate" ] || { echo "perf: no candidate figure in $OUT/unit/decode/sim.log" >&2; exit 1; }

# JOB
# The test plan's job runs alone, so the span from the descriptor request to
# the last write response is the job time.
echo "perf_job 1" > "$OUT/list.txt"
TEST_LIST=$OUT/list.txt KNOWN_LIST=/dev/null BUILD=$OUT bash dv/tests/run_top.sh > "$OUT/top.log" 2>&1 ||
  { tail -n 20 "$OUT/top.log"; echo "perf: job run failed" >&2; exit 1; }
job=$(grep -o 'span=[0-9]*' "$OUT/top.log" | head -n 1 | cut -d= -f2)
[ -n "$job" ] || { echo "perf: no job figure in $OUT/top.log" >&2; exit 1; }

report() {
  local verdict=met
  [ "$2" -le "$3" ] || verdict=missed
  printf '%-44s %7d cycles, target %6d, %s\n' "$1" "$2" "$3" "$verdict"
}
report "candidate N=512 K=164, start to verdict" "$candidate" 1100
report "test plan job, descriptor request to status" "$job" 24000
