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

# A build whose stamp (dv/tests/stamp.sh) is that of the binary in the object folder is skipped.
# Verilator's own check would build again when only the number of build jobs differs. The stamp
# also holds every input file that the last build listed, for sources outside the repository.
stamp_script=$(cd "$(dirname "$0")/.." && pwd)/dv/tests/stamp.sh

build_stamp() {
  local inputs
  inputs=$(sed -e 's/^[^:]*://' -e 's/\\$//' "$3/V$2__ver.d" 2> /dev/null | tr ' ' '\n' | sed '/^$/d' |
    sort -u | xargs -r sha256sum 2>&1 | sha256sum)
  bash "$stamp_script" build "$1" "$(sha256sum < "$1")" "$2" "${coverage[@]}" "$inputs"
}

# The stamp is written after the build, from the input list that the build has just written, so
# that the next check reads the same list.
build() {
  local stamp
  stamp=$(build_stamp "$@") || stamp=
  if [ -n "$stamp" ] && [ -x "$3/V$2" ] && [ "$(cat "$3/build.stamp" 2> /dev/null)" = "$stamp" ]; then
    echo "$3/V$2 has the stamp of this build"
    return
  fi
  rm -f "$3/build.stamp"
  mkdir -p "$3"
  verilator --binary --assert --timing --timescale 1ns/1ps --x-assign unique --x-initial unique \
    "${coverage[@]}" -j "$4" --top-module "$2" -f "$1" -Mdir "$3" || return
  stamp=$(build_stamp "$@") || stamp=
  [ -z "$stamp" ] || echo "$stamp" > "$3/build.stamp"
}

# VERILATOR_OBJ names one object folder for every build of the testbench, so that targets with
# the same options build it once.
if [ "${1:-}" = --compile ]; then
  [ $# -eq 4 ] || usage
  build "$2" "$3" "${VERILATOR_OBJ:-$4}" "$(nproc)"
  exit
fi

# A build ahead of the runs, with the same arguments, which the run's own build then finds
# up to date. The run builds again after a failure here and reports it.
if [ "${1:-}" = --prebuild ]; then
  [ $# -eq 4 ] || [ $# -eq 5 ] || usage
  mkdir -p "$4"
  build "$2" "$3" "${VERILATOR_OBJ:-$4/obj}" "${5:-$(nproc)}" > "$4/prebuild.log" 2>&1
  exit
fi

[ $# -ge 4 ] || usage
filelist=$1
top=$2
joblist=$3
outdir=$4
jobs=${5:-$(nproc)}
obj=${VERILATOR_OBJ:-$outdir/obj}
mkdir -p "$outdir"

# The stamp of the sources and tools is taken before the build, and without it no run leaves a
# stamp or takes one over.
STAMP_BASE=$(bash "$stamp_script" "$filelist" "$(sha256sum < "$filelist")") ||
  STAMP_BASE=

# BUILD
if ! build "$filelist" "$top" "$obj" "$jobs" > "$outdir/build.log" 2>&1; then
  tail -n 40 "$outdir/build.log" >&2
  while read -r name _; do
    [ -n "${name:-}" ] || continue
    cp "$outdir/build.log" "$outdir/$name.log"
    echo 125 > "$outdir/$name.rc"
  done < "$joblist"
  exit 0
fi
build_stamp=$(cat "$obj/build.stamp" 2> /dev/null) || build_stamp=
[ -n "$build_stamp" ] || STAMP_BASE=
STAMP_BASE=${STAMP_BASE:+$STAMP_BASE $build_stamp}

# TAKING OVER
# A run's stamp adds its options and arguments to that of the sources, with a file or folder
# named by an argument replaced by a hash of its contents.
run_stamp() {
  local arg value
  [ -n "$STAMP_BASE" ] || return 0
  {
    echo "$STAMP_BASE" "${VERILATOR_COVERAGE:-}" "${SIM_TIMEOUT:-900}"
    for arg; do
      value=${arg#+*=}
      if [[ "$arg" == +*=* && -e "$value" ]]; then
        echo "${arg%%=*}=$(cd "$value" 2> /dev/null && find -L . -type f -print0 | sort -z |
          xargs -0 sha256sum | sha256sum || sha256sum < "$value")"
      else
        echo "$arg"
      fi
    done
  } | sha256sum | cut -d' ' -f1
}

# VERILATOR_REUSE names the output folder of an earlier batch. A passing run there with the same
# stamp is copied instead of run again.
take_over() {
  local outdir=$1 name=$2 stamp=$3 from=${VERILATOR_REUSE:-}
  [ -n "$from" ] && [ -n "$stamp" ] || return 1
  [ "$(cat "$from/$name.stamp" 2> /dev/null)" = "$stamp" ] || return 1
  [ "$(cat "$from/$name.rc" 2> /dev/null)" = 0 ] || return 1
  if [ -n "${VERILATOR_COVERAGE:-}" ]; then
    [ -s "$from/$name.dat" ] && cp "$from/$name.dat" "$outdir/$name.dat" || return 1
  fi
  cp "$from/$name.log" "$outdir/$name.log" || return 1
  echo "$from" > "$outdir/$name.reused"
  echo "$stamp" > "$outdir/$name.stamp"
  echo 0 > "$outdir/$name.rc"
}

# RUN
# Job lines are as in sim_poppy.sh. A run starts from a random state when
# INIT is not -, and from zeros otherwise. The error limit lets a failing run
# reach its summary line, so errors are found in the log, because Verilator
# then exits 0 after $error.
run_one() {
  local outdir=$1 obj=$2 top=$3 name=$4 seed=$5 init=$6
  shift 6
  local reset=0 rc=0 data=() stamp
  [ "$init" = - ] || reset=2
  stamp=$(run_stamp "$top" "$name" "$seed" "$reset" "$@")
  rm -f "$outdir/$name".{rc,stamp,dat,reused}
  take_over "$outdir" "$name" "$stamp" && return
  [ -z "${VERILATOR_COVERAGE:-}" ] || data=(+verilator+coverage+file+"$outdir/$name.dat")
  timeout "${SIM_TIMEOUT:-900}" "$obj/V$top" "$@" "${data[@]}" +verilator+seed+"$seed" \
    +verilator+rand+reset+"$reset" +verilator+error+limit+1000 > "$outdir/$name.log" 2>&1 || rc=$?
  if [ "$rc" -eq 0 ] && grep -q '%Error' "$outdir/$name.log"; then rc=1; fi
  echo "$rc" > "$outdir/$name.rc"
  [ -z "$stamp" ] || echo "$stamp" > "$outdir/$name.stamp"
}
export -f run_stamp take_over run_one
export SIM_TIMEOUT STAMP_BASE

grep -v '^[[:space:]]*$' "$joblist" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$outdir" "$obj" "$top"
