#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 --compile FILELIST TOP | $0 --prebuild FILELIST TOP OUTDIR [JOBS] |" \
    "$0 FILELIST TOP JOBLIST OUTDIR [JOBS]" >&2
  exit 2
}

command -v poppy > /dev/null || { echo "error: poppy is not on PATH" >&2; exit 3; }

if [ "${1:-}" = --compile ]; then
  [ $# -eq 3 ] || usage
  # shellcheck disable=SC2086
  exec poppy sim --timescale 1ns/1ps --lint-only ${SIM_OPTIONS:-} -f "$2" --top "$3"
fi

# The batch compiles for itself, so there is nothing to build ahead.
if [ "${1:-}" = --prebuild ]; then
  [ $# -eq 4 ] || [ $# -eq 5 ] || usage
  exit 0
fi

[ $# -ge 4 ] || usage
filelist=$1
top=$2
joblist=$3
outdir=$4
jobs=${5:-$(nproc)}
mkdir -p "$outdir"

# LANES
# A job line is NAME SEED INIT PLUSARGS..., where INIT is - or the module that
# starts from a random state. Each job leaves OUTDIR/NAME.log and NAME.rc.
lanes=$outdir/lanes.txt
names=()
: > "$lanes"
while read -r name seed init args; do
  [ -n "${name:-}" ] || continue
  row="$args --seed $seed"
  if [ "$init" != - ]; then
    row="$row --two-state=random:$seed --two-state-module $init"
  fi
  echo "$row" >> "$lanes"
  names+=("$name")
done < "$joblist"

# RUN
# Rows run on one thread along one repeatable path, so the compile they are forked from keeps
# no threads. With the default threads a late row of a loaded batch hung without output.
rm -rf "$outdir/batch"
# shellcheck disable=SC2086
poppy batch --plain --timescale 1ns/1ps --threads 1 --repeat ${SIM_OPTIONS:-} -f "$filelist" \
  --top "$top" --lanes "$lanes" --out "$outdir/batch" -j "$jobs" --timeout "${SIM_TIMEOUT:-900}" \
  > "$outdir/batch.log" 2>&1 || true

# RESULTS
for i in "${!names[@]}"; do
  name=${names[$i]}
  cat "$outdir/batch/rows/$i/stdout" "$outdir/batch/rows/$i/stderr" > "$outdir/$name.log" 2> /dev/null || true
  record=$(awk -v row="$i" '$1 == row' "$outdir/batch/records.txt" 2> /dev/null || true)
  case "$record" in
    *"EXIT status="*) rc=${record##*status=} ;;
    *timeout*) rc=124; echo "simulator: timeout" >> "$outdir/$name.log" ;;
    *) rc=125; echo "simulator: no record of this run" >> "$outdir/$name.log" ;;
  esac
  echo "$rc" > "$outdir/$name.rc"
done
