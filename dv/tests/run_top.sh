#!/usr/bin/env bash
set -euo pipefail

cd "$(dirname "$0")/../.."

BUILD=${BUILD:-build}
OUT=$BUILD/top
JOBS=${JOBS:-$(nproc)}
TEST_LIST=${TEST_LIST:-dv/tests/top_tests.txt}
KNOWN_LIST=${KNOWN_LIST:-dv/tests/known_failing.txt}
FILE_LIST=${FILE_LIST:-dv/tb/tb_top.f}
TOP=tb_top
DUT=rwb_pdcch_top
# An empty SECOND_SIMULATOR runs every test in the first one alone.
SECOND_SIMULATOR=${SECOND_SIMULATOR-tools/sim_verilator.sh}

fail_setup() {
  echo "run_top: $*" >&2
  exit 1
}

# The team simulator's wrapper is named in the tools make include.
SIMULATOR=${SIM_BATCH:-$(sed -n 's/^SIM_BATCH[[:space:]]*:\?=[[:space:]]*//p' tools/tools.mk 2> /dev/null)}
[ -n "$SIMULATOR" ] || fail_setup "SIM_BATCH is not set in the environment or in tools/tools.mk"

command -v python3 > /dev/null || fail_setup "python3 is not on PATH"
[ -x "$SIMULATOR" ] || fail_setup "$SIMULATOR is missing"
[ -z "$SECOND_SIMULATOR" ] || [ -x "$SECOND_SIMULATOR" ] || fail_setup "$SECOND_SIMULATOR is missing"
mkdir -p "$OUT"

# COMPILE ONLY
if [ -n "${COMPILE_ONLY:-}" ]; then
  "$SIMULATOR" --compile "$FILE_LIST" "$TOP"
  if [ -n "$SECOND_SIMULATOR" ]; then
    mkdir -p "$OUT/verilator"
    "$SECOND_SIMULATOR" --compile "$FILE_LIST" "$TOP" "$OUT/verilator/obj" > "$OUT/verilator_build.log" 2>&1 ||
      { tail -n 40 "$OUT/verilator_build.log"; exit 1; }
  fi
  echo "run_top: testbench compiles"
  exit 0
fi

# TEST LIST
# A line is SCENARIO SEED, followed by the flags verilator (also run in the
# second simulator) and random-init (the block starts from a random state).
declare -A known_reason
if [ -f "$KNOWN_LIST" ]; then
  while read -r scenario seed reason; do
    case "$scenario" in '' | '#'*) continue ;; esac
    [[ "$seed" =~ ^[0-9]+$ && -n "$reason" ]] || fail_setup "cannot read $KNOWN_LIST: $scenario $seed $reason"
    known_reason[${scenario}_$seed]=$reason
  done < "$KNOWN_LIST"
fi

names=()
: > "$OUT/jobs.txt"
: > "$OUT/jobs_second.txt"
: > "$OUT/generate.txt"
while read -r scenario seed flags; do
  case "$scenario" in '' | '#'*) continue ;; esac
  [[ "$seed" =~ ^[0-9]+$ ]] || fail_setup "cannot read $TEST_LIST: $scenario $seed $flags"
  name=${scenario}_$seed
  init=-
  second=0
  for flag in $flags; do
    case "$flag" in
      verilator) [ -z "$SECOND_SIMULATOR" ] || second=1 ;;
      random-init) init=$DUT ;;
      *) fail_setup "unknown flag $flag in $TEST_LIST" ;;
    esac
  done
  names+=("$name")
  echo "$scenario $seed $OUT/$name" >> "$OUT/generate.txt"
  line="$name $seed $init +VEC=$OUT/$name +SEED=$seed +NAME=$name"
  echo "$line" >> "$OUT/jobs.txt"
  if [ "$second" -eq 1 ]; then echo "$line" >> "$OUT/jobs_second.txt"; fi
done < "$TEST_LIST"
[ "${#names[@]}" -gt 0 ] || fail_setup "$TEST_LIST holds no test"

# EARLY BUILDS
# A build needs no vectors, so it starts beside their generation. A wrapper whose batch
# compiles for itself builds nothing here. A failure here is not judged, because the run
# builds again and reports it.
"$SIMULATOR" --prebuild "$FILE_LIST" "$TOP" "$OUT/sim" "$JOBS" &
first_build=$!
second_build=
if [ -s "$OUT/jobs_second.txt" ]; then
  "$SECOND_SIMULATOR" --prebuild "$FILE_LIST" "$TOP" "$OUT/verilator" "$JOBS" &
  second_build=$!
fi

# VECTORS
# Vector folders are kept in VECTORS under a stamp of the model's sources, the Python packages,
# the scenario and the seed, so that targets and mutant copies that share the folder generate
# each one once. A folder is written under a temporary name and renamed when complete, because
# several runners can generate the same one at once. A failed generation is never kept.
generate() {
  local key folder temp
  key=$(printf '%s\n' "$model_stamp" "$1" "$2" | sha256sum | cut -c1-20)
  folder=$VECTORS/${1}_${2}_$key
  rm -rf "$3"
  if [ -d "$folder" ]; then
    echo "vectors from $folder" > "$3.gen.log"
  else
    temp=$(mktemp -d "$VECTORS/.${1}_${2}.XXXXXX")
    if python3 dv/model/gen_vectors.py --scenario "$1" --seed "$2" --out "$temp" > "$3.gen.log" 2>&1; then
      mv -T "$temp" "$folder" 2> /dev/null || rm -rf "$temp"
    else
      rm -rf "$temp"
      echo "generator failed" >> "$3.gen.log"
      return
    fi
  fi
  ln -s "$folder" "$3"
}
VECTORS=${VECTORS:-$BUILD/vectors}
mkdir -p "$VECTORS"
VECTORS=$(cd "$VECTORS" && pwd)
model_stamp=$(bash dv/tests/stamp.sh --model) || fail_setup "cannot hash the model's sources"
export -f generate
export VECTORS model_stamp
xargs -P "$JOBS" -L 1 bash -c 'generate "$0" "$@"' < "$OUT/generate.txt"

# LONGEST FIRST
# Runs from a random start state take about twice as long, and otherwise a run's length
# follows the size of its vector folder. The longest start first, so that the batch does
# not end on a few long runs. Verdicts are reported in the list's order.
longest_first() {
  local name seed init rest size
  while read -r name seed init rest; do
    size=$(du -skL "$OUT/$name" 2> /dev/null | cut -f1) || size=0
    echo "$([ "$init" = - ] && echo 0 || echo 1) ${size:-0} $name $seed $init $rest"
  done < "$1" | sort -s -k1,1nr -k2,2nr | cut -d' ' -f3- > "$1.sorted"
  mv "$1.sorted" "$1"
}
longest_first "$OUT/jobs.txt"
longest_first "$OUT/jobs_second.txt"

# SIMULATION
# The second simulator runs beside the first one's batch.
first_rc=0
second_rc=0
wait "$first_build" || true
"$SIMULATOR" "$FILE_LIST" "$TOP" "$OUT/jobs.txt" "$OUT/sim" "$JOBS" &
first_pid=$!
if [ -n "$second_build" ]; then
  wait "$second_build" || true
  "$SECOND_SIMULATOR" "$FILE_LIST" "$TOP" "$OUT/jobs_second.txt" "$OUT/verilator" "$JOBS" ||
    second_rc=$?
fi
wait "$first_pid" || first_rc=$?
[ "$first_rc" -eq 0 ] || exit "$first_rc"
[ "$second_rc" -eq 0 ] || exit "$second_rc"

# RESULTS
# Each run must print exactly one result line and agree with its exit code.
passed=0
failed=0
known=0
judge() {
  local name=$1 where=$2 log=$3 rc_file=$4 verdict detail rc lines
  if grep -q "generator failed" "$OUT/$name.gen.log" 2> /dev/null; then
    verdict=FAIL
    detail="vector generation failed, see $OUT/$name.gen.log"
  else
    rc=$(cat "$rc_file" 2> /dev/null || echo missing)
    lines=$(grep -cE "^(PASS|FAIL) $name " "$log" 2> /dev/null || true)
    if [ "$lines" != 1 ]; then
      verdict=FAIL
      detail="no result line (exit $rc), see $log"
    else
      detail=$(grep -E "^(PASS|FAIL) $name " "$log")
      verdict=${detail%% *}
      if [ "$verdict" = PASS ] && [ "$rc" != 0 ]; then
        verdict=FAIL
        detail="$detail, but exit $rc, see $log"
      fi
    fi
  fi
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $where $detail"
    if [ -n "${known_reason[$name]:-}" ]; then
      echo "note: $name passes but is listed in $KNOWN_LIST"
    fi
  elif [ -n "${known_reason[$name]:-}" ]; then
    known=$((known + 1))
    echo "KNOWN-FAIL $where $name (${known_reason[$name]}): $detail"
  else
    failed=$((failed + 1))
    echo "FAIL $where $detail"
  fi
}

for name in "${names[@]}"; do
  judge "$name" sim "$OUT/sim/$name.log" "$OUT/sim/$name.rc"
done
while read -r name _; do
  [ -n "${name:-}" ] || continue
  judge "$name" verilator "$OUT/verilator/$name.log" "$OUT/verilator/$name.rc"
done < "$OUT/jobs_second.txt"

echo "top: $passed passed, $failed failed, $known known failing"
[ "$failed" -eq 0 ]
