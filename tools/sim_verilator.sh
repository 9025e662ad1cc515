#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 --compile FILELIST TOP OBJDIR | $0 --prebuild FILELIST TOP OUTDIR [JOBS] |" \
    "$0 FILELIST TOP JOBLIST OUTDIR [JOBS]" >&2
  exit 2
}

command -v verilator > /dev/null || { echo "error: verilator is not on PATH" >&2; exit 3; }

# VERILATOR_COVERAGE names a configuration file and turns on line coverage and the
# testbench's cover points. Each run then leaves its data in OUTDIR/NAME.dat.
coverage=()
if [ -n "${VERILATOR_COVERAGE:-}" ]; then
  coverage=(--coverage-line --coverage-user "$VERILATOR_COVERAGE")
fi

build() {
  verilator --binary --assert --timing --timescale 1ns/1ps --x-assign unique --x-initial unique \
    "${coverage[@]}" -j "$4" --top-module "$2" -f "$1" -Mdir "$3"
}

if [ "${1:-}" = --compile ]; then
  [ $# -eq 4 ] || usage
  build "$2" "$3" "$4" "$(nproc)"
  exit
fi

# A build ahead of the runs, with the same arguments, which the run's own build then finds
# up to date. The run builds again after a failure here and reports it.
if [ "${1:-}" = --prebuild ]; then
  [ $# -eq 4 ] || [ $# -eq 5 ] || usage
  mkdir -p "$4"
  build "$2" "$3" "$4/obj" "${5:-$(nproc)}" > "$4/prebuild.log" 2>&1
  exit
fi

[ $# -ge 4 ] || usage
filelist=$1
top=$2
joblist=$3
outdir=$4
jobs=${5:-$(nproc)}
mkdir -p "$outdir"

# BUILD
if ! build "$filelist" "$top" "$outdir/obj" "$jobs" > "$outdir/build.log" 2>&1; then
  tail -n 40 "$outdir/build.log" >&2
  while read -r name _; do
    [ -n "${name:-}" ] || continue
    cp "$outdir/build.log" "$outdir/$name.log"
    echo 125 > "$outdir/$name.rc"
  done < "$joblist"
  exit 0
fi

# RUN
# Job lines are as in sim_poppy.sh. A run starts from a random state when
# INIT is not -, and from zeros otherwise. The error limit lets a failing run
# reach its summary line, so errors are found in the log, because Verilator
# then exits 0 after $error.
run_one() {
  local outdir=$1 top=$2 name=$3 seed=$4 init=$5
  shift 5
  local reset=0 rc=0 data=()
  [ "$init" = - ] || reset=2
  [ -z "${VERILATOR_COVERAGE:-}" ] || data=(+verilator+coverage+file+"$outdir/$name.dat")
  timeout "${SIM_TIMEOUT:-900}" "$outdir/obj/V$top" "$@" "${data[@]}" +verilator+seed+"$seed" \
    +verilator+rand+reset+"$reset" +verilator+error+limit+1000 > "$outdir/$name.log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ] && grep -q '%Error' "$outdir/$name.log"; then rc=1; fi
  echo "$rc" > "$outdir/$name.rc"
}
export -f run_one
export SIM_TIMEOUT

grep -v '^[[:space:]]*$' "$joblist" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$outdir" "$top"
