#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
OUT=$BUILD/perf
export VECTORS=${VECTORS:-$BUILD/vectors}
mkdir -p "$OUT"

# RUNS
# The decode bench times each perf case from the decoder's start to its
# verdict, and runs in the background beside the job runs. The test plan's job
# runs alone, so the span from the descriptor request to the last write
# response is the job time. It runs in the four combinations of adaptive
# decoding and early rejection, at the reset thresholds, with OSD on and the
# budget of 24,000 cycles, and each is held to the target. The jobs without
# either bit and with adaptive decoding alone also run with OSD disabled, for
# comparison. A job of 48 noise-only candidates at AL4 with 41 bits, where the
# reset thresholds reject most, runs with and without early rejection and OSD
# disabled, and the two spans are printed with no target.
# With OSD enabled, the OSD attempts and the osd_skipped records of each of the
# four jobs are printed from the testbench's job line. With OSD disabled, the
# jobs with early rejection must be shorter than the same jobs without it. One
# PBCH block is timed by the cover module from its eight-path decode's start to
# its verdict and held to the candidate target, and a PBCH job of 16 blocks and
# the noise-only jobs at 40 and 60 bits are printed with no target.
# The decode bench's run in make test is taken over when its stamp is that of this run.
log=$OUT/unit/decode/sim.log
earlier=$BUILD/unit/decode
stamp=$(bash dv/tests/stamp.sh sim decode "${SEED:-1}" "${SIM_TIMEOUT:-900}") || stamp=
decode_pid=
if [ -n "$stamp" ] && [ "$(cat "$earlier/sim.stamp" 2> /dev/null)" = "$stamp" ]; then
  log=$earlier/sim.log
  echo "perf: decode bench run of make test taken over, $log" > "$OUT/decode.log"
else
  make --no-print-directory unit-decode BUILD="$OUT" SIM_ONLY=1 SEED="${SEED:-1}" \
    SIM_TIMEOUT="${SIM_TIMEOUT:-900}" > "$OUT/decode.log" 2>&1 &
  decode_pid=$!
fi
printf '%s 1\n' perf_job perf_job_no_osd perf_job_adaptive perf_job_adaptive_no_osd perf_job_reject \
  perf_job_adaptive_reject perf_noise_reject perf_noise_no_reject perf_job_reject_no_osd \
  perf_job_adaptive_reject_no_osd perf_pbch_block perf_pbch_job boundary_noise_40 boundary_noise_60 \
  > "$OUT/list.txt"
top_rc=0
TEST_LIST=$OUT/list.txt KNOWN_LIST=/dev/null BUILD=$OUT bash dv/tests/run_top.sh > "$OUT/top.log" 2>&1 ||
  top_rc=$?
decode_rc=0
[ -z "$decode_pid" ] || wait "$decode_pid" || decode_rc=$?

# CANDIDATE
# The N=512, K=164 candidate is held to the latency target, and the test
# plan's (N, K) pairs and the split loop are printed beside it.
[ "$decode_rc" -eq 0 ] || { tail -n 20 "$OUT/decode.log"; echo "perf: decode bench failed" >&2; exit 1; }
candidate=$(grep -ho 'PERF candidate_cycles=[0-9]*' "$log" | head -n 1 | cut -d= -f2)
[ -n "$candidate" ] || { echo "perf: no candidate figure in $log" >&2; exit 1; }
split=$(grep -ho 'PERF split_cycles=[0-9.]*' "$log" | head -n 1 | cut -d= -f2)
[ -n "$split" ] || { echo "perf: no split loop figure in $log" >&2; exit 1; }
escalated=$(grep -ho 'PERF escalated_cycles=[0-9]*' "$log" | head -n 1 | cut -d= -f2)
[ -n "$escalated" ] || { echo "perf: no escalated candidate figure in $log" >&2; exit 1; }
four_lane=$(grep -ho 'PERF four_lane_cycles=[0-9]*' "$log" | head -n 1 | cut -d= -f2)
[ -n "$four_lane" ] || { echo "perf: no four-lane figure in $log" >&2; exit 1; }
grep -q 'PERF case=perf_n[0-9]*_k[0-9]*_al' "$log" ||
  { echo "perf: no test plan decode figures in $log" >&2; exit 1; }

# JOB
[ "$top_rc" -eq 0 ] || { tail -n 20 "$OUT/top.log"; echo "perf: job run failed" >&2; exit 1; }
# A lookup that finds nothing leaves its figure empty, and the check below it fails the run.
span_of() {
  grep -o "PASS $1 .*span=[0-9]*" "$OUT/top.log" | head -n 1 | grep -o 'span=[0-9]*' | cut -d= -f2 || true
}
job=$(span_of perf_job_1)
[ -n "$job" ] || { echo "perf: no job figure in $OUT/top.log" >&2; exit 1; }
job_no_osd=$(span_of perf_job_no_osd_1)
[ -n "$job_no_osd" ] || { echo "perf: no figure for the job without OSD in $OUT/top.log" >&2; exit 1; }
job_adaptive=$(span_of perf_job_adaptive_1)
[ -n "$job_adaptive" ] || { echo "perf: no figure for the adaptive job in $OUT/top.log" >&2; exit 1; }
job_adaptive_no_osd=$(span_of perf_job_adaptive_no_osd_1)
[ -n "$job_adaptive_no_osd" ] ||
  { echo "perf: no figure for the adaptive job without OSD in $OUT/top.log" >&2; exit 1; }
job_reject=$(span_of perf_job_reject_1)
[ -n "$job_reject" ] || { echo "perf: no figure for the job with early rejection in $OUT/top.log" >&2; exit 1; }
job_adaptive_reject=$(span_of perf_job_adaptive_reject_1)
[ -n "$job_adaptive_reject" ] ||
  { echo "perf: no figure for the adaptive job with early rejection in $OUT/top.log" >&2; exit 1; }
noise_reject=$(span_of perf_noise_reject_1)
[ -n "$noise_reject" ] ||
  { echo "perf: no figure for the noise job with early rejection in $OUT/top.log" >&2; exit 1; }
noise_no_reject=$(span_of perf_noise_no_reject_1)
[ -n "$noise_no_reject" ] ||
  { echo "perf: no figure for the noise job without early rejection in $OUT/top.log" >&2; exit 1; }

job_reject_no_osd=$(span_of perf_job_reject_no_osd_1)
[ -n "$job_reject_no_osd" ] ||
  { echo "perf: no figure for the job with early rejection without OSD in $OUT/top.log" >&2; exit 1; }
job_adaptive_reject_no_osd=$(span_of perf_job_adaptive_reject_no_osd_1)
[ -n "$job_adaptive_reject_no_osd" ] ||
  { echo "perf: no figure for the adaptive job with early rejection without OSD in $OUT/top.log" >&2; exit 1; }
pbch_job=$(span_of perf_pbch_job_1)
[ -n "$pbch_job" ] || { echo "perf: no figure for the PBCH job in $OUT/top.log" >&2; exit 1; }
noise_40=$(span_of boundary_noise_40_1)
[ -n "$noise_40" ] || { echo "perf: no figure for the 40-bit noise job in $OUT/top.log" >&2; exit 1; }
noise_60=$(span_of boundary_noise_60_1)
[ -n "$noise_60" ] || { echo "perf: no figure for the 60-bit noise job in $OUT/top.log" >&2; exit 1; }
pbch_log=$OUT/top/sim/perf_pbch_block_1.log
pbch_block=$(grep -ho 'PERF pbch_decode_cycles=[0-9]*' "$pbch_log" 2> /dev/null | head -n 1 | cut -d= -f2) || true
[ -n "$pbch_block" ] || { echo "perf: no PBCH decode figure in $pbch_log" >&2; exit 1; }

# The testbench prints the rejected records of a run, each checked against the model.
rejected_of() {
  local log=$OUT/top/sim/$1_1.log counts
  counts=$(grep -o 'early rejection: the model rejects [0-9]* of [0-9]* tested records' "$log" 2> /dev/null |
    head -n 1 | sed -E 's/.* rejects ([0-9]+) of ([0-9]+) .*/\1 \2/') || true
  [[ "$counts" =~ ^[0-9]+\ [0-9]+$ ]] || { echo "perf: no count of rejected records in $log" >&2; exit 1; }
  echo "$counts"
}
read -r noise_rejected noise_tested <<< "$(rejected_of perf_noise_reject)"
read -r noise_40_rejected noise_40_tested <<< "$(rejected_of boundary_noise_40)"
read -r noise_60_rejected noise_60_tested <<< "$(rejected_of boundary_noise_60)"

# OSD attempts and osd_skipped records of the single job of a run
osd_of() {
  local log=$OUT/top/sim/$1_1.log counts
  counts=$(grep -o 'osd_attempts=[0-9]* osd_skipped=[0-9]*' "$log" 2> /dev/null | head -n 1 |
    sed -E 's/osd_attempts=([0-9]+) osd_skipped=([0-9]+)/\1 \2/') || true
  [[ "$counts" =~ ^[0-9]+\ [0-9]+$ ]] || { echo "perf: no OSD counts in $log" >&2; exit 1; }
  echo "$counts"
}
read -r attempts skipped <<< "$(osd_of perf_job)"
read -r attempts_adaptive skipped_adaptive <<< "$(osd_of perf_job_adaptive)"
read -r attempts_reject skipped_reject <<< "$(osd_of perf_job_reject)"
read -r attempts_adaptive_reject skipped_adaptive_reject <<< "$(osd_of perf_job_adaptive_reject)"
# A lookup inside a substitution cannot stop the script, so every count is checked here.
for figure in "$noise_rejected" "$noise_tested" "$noise_40_rejected" "$noise_40_tested" "$noise_60_rejected" \
  "$noise_60_tested" "$attempts" "$skipped" "$attempts_adaptive" "$skipped_adaptive" "$attempts_reject" \
  "$skipped_reject" "$attempts_adaptive_reject" "$skipped_adaptive_reject"; do
  [[ "$figure" =~ ^[0-9]+$ ]] || { echo "perf: a count of rejected records or OSD attempts is missing" >&2; exit 1; }
done

# A figure over its target fails the run, after every figure is printed.
missed=0
report() {
  local verdict=met
  [[ "$2" =~ ^[0-9]+$ ]] || { echo "perf: cannot read the figure '$2' of $1" >&2; exit 1; }
  if [ "$2" -gt "$3" ]; then
    verdict=missed
    missed=$((missed + 1))
  fi
  printf '%-44s %7d cycles, target %6d, %s\n' "$1" "$2" "$3" "$verdict"
}
report "candidate N=512 K=164, start to verdict" "$candidate" 1100
report "PBCH block N=512 K=56, start to verdict" "$pbch_block" 1100
report "escalated N=512 K=164, two to eight paths" "$escalated" 1100
report "test plan job, descriptor request to status" "$job" 24000
report "the same job, adaptive" "$job_adaptive" 24000
report "the same job, early rejection" "$job_reject" 24000
report "the same job, adaptive and early rejection" "$job_adaptive_reject" 24000
printf '%-44s %7d attempts, %d osd_skipped records\n' "OSD of the test plan job" "$attempts" "$skipped"
printf '%-44s %7d attempts, %d osd_skipped records\n' "the same, adaptive" "$attempts_adaptive" \
  "$skipped_adaptive"
printf '%-44s %7d attempts, %d osd_skipped records\n' "the same, early rejection" "$attempts_reject" \
  "$skipped_reject"
printf '%-44s %7d attempts, %d osd_skipped records\n' "the same, adaptive and early rejection" \
  "$attempts_adaptive_reject" "$skipped_adaptive_reject"
printf '%-44s %7d cycles\n' "the same job with OSD disabled" "$job_no_osd"
printf '%-44s %7d cycles\n' "the same job, adaptive, OSD disabled" "$job_adaptive_no_osd"
report "the same, early rejection, OSD disabled" "$job_reject_no_osd" "$((job_no_osd - 1))"
report "the same, both bits, OSD disabled" "$job_adaptive_reject_no_osd" "$((job_adaptive_no_osd - 1))"
printf '%-44s %7d cycles\n' "PBCH job of 16 blocks" "$pbch_job"
printf '%-44s %7d cycles, %d of %d records rejected\n' "noise job of 40 bits, set thresholds" \
  "$noise_40" "$noise_40_rejected" "$noise_40_tested"
printf '%-44s %7d cycles, %d of %d records rejected\n' "noise job of 60 bits, set thresholds" \
  "$noise_60" "$noise_60_rejected" "$noise_60_tested"
printf '%-44s %7d cycles\n' "four-lane two-path group" "$four_lane"
printf '%-44s %7d cycles, %d of %d records rejected\n' "noise job AL4 41 bits, early rejection" \
  "$noise_reject" "$noise_rejected" "$noise_tested"
printf '%-44s %7d cycles\n' "the same job without early rejection" "$noise_no_reject"
printf '%-44s %7d cycles\n' "saved by early rejection" "$((noise_no_reject - noise_reject))"
printf '%-44s %7s cycles\n' "split loop, per split" "$split"
grep -ho 'PERF case=perf_n[0-9]*_k[0-9]*_al[0-9]* .*' "$log" |
  sed -E 's/.*case=perf_n[0-9]+_k[0-9]+_al([0-9]+) n=([0-9]+) k=([0-9]+) nodes=([0-9]+) cycles=([0-9]+)/\2 \3 \1 \4 \5/' |
  while read -r n k al nodes cycles; do
    printf '%-44s %7d cycles\n' "decode N=$n K=$k AL$al, $nodes nodes" "$cycles"
  done

[ "$missed" -eq 0 ] || { echo "perf: $missed latency targets missed" >&2; exit 1; }
