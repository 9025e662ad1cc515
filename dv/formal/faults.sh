#!/usr/bin/env bash
set -euo pipefail

# Runs a proof of run.sh on a copy of rtl/ with one line of faults.tsv replaced, and passes when
# a proof fails with a trace. A row's bound column runs its proofs bounded at that depth from
# reset in place of their engines. Extra arguments are passed on as FORMAL_ONLY would be, to run
# other proofs.
root="$(cd "$(dirname "$0")/../.." && pwd)"
table="${root}/dv/formal/faults.tsv"

[[ $# -ge 1 ]] || { echo "usage: $0 ID [PROOF...]" >&2; exit 2; }
id="$1"
shift

row="$(awk -F'\t' -v id="${id}" 'NR > 1 && $1 == id' "${table}")"
[[ -n "${row}" ]] || { echo "error: no fault ${id} in ${table}" >&2; exit 2; }
IFS=$'\t' read -r _ proof file old new bound <<< "${row}"
[[ "${bound:--}" != - ]] || bound=""
[[ $# -eq 0 ]] || proof="$*"

mkdir -p "${BUILD:-build}/formal-faults"
work="$(cd "${BUILD:-build}/formal-faults" && pwd)/${id}"
rm -rf "${work}"
mkdir -p "${work}"
cp -r "${root}/rtl" "${work}/rtl"

# The old text must occur exactly once, so the fault lands where the table says.
OLD="${old}" NEW="${new}" python3 - "${work}/rtl/${file}" << 'PY'
import os, sys
path = sys.argv[1]
text = open(path).read()
old, new = os.environ["OLD"], os.environ["NEW"]
count = text.count(old + "\n")
if count != 1:
    sys.exit(f"error: the old text occurs {count} times in {path}")
open(path, "w").write(text.replace(old + "\n", new + "\n"))
PY

status=0
BUILD="${work}" FORMAL_RTL="${work}/rtl" FORMAL_ONLY="${proof}" FORMAL_BOUND="${bound}" FORMAL_PROVE_ONLY=1 \
  bash "${root}/dv/formal/run.sh" || status=$?
if [[ ${status} -eq 0 ]]; then
  echo "fault ${id}: not found, every run passed"
  exit 1
fi

# VERDICT
# Only a failed proof task has a trace. An undecided induction step shows a weak spot, not a fault.
traces="$(cat "${work}"/formal/*/result 2> /dev/null | awk -F'|' '$2 == "prove" && $4 == "FAIL"')"
if [[ -n "${traces}" ]]; then
  echo "fault ${id}: found with a trace"
  exit 0
fi
echo "fault ${id}: no trace, the proofs are only undecided or did not run"
exit 1
