#!/usr/bin/env bash
set -euo pipefail

# Runs proofs on a copy of the RTL with one deliberate fault of the list manager. A fault is
# detected when a proof that passes on the design fails on the copy.
#   dv/formal/faults.sh FAULT "PROOF ..."
root="$(cd "$(dirname "$0")/../.." && pwd)"
fault="${1:?fault name}"
proofs="${2:?proof names}"

# FAULTS
# name | file | text of the design | text of the copy
faults="\
sibling_decision|rwb_list_manager.sv|place_decision[slot] = !keep_bit_m2[parent];|\
place_decision[slot] = keep_bit_m2[parent];
seven_survivors|rwb_list_manager.sv|(child_rank[child] < CountW'(Paths))|\
(child_rank[child] < CountW'(Paths - 1))
full_freed_source|rwb_list_manager.sv|place_source[slot]   = Paths'(1) << parent;|\
place_source[slot]   = (active_q == '1) ? Paths'(1) << slot : Paths'(1) << parent;"

line="$(awk -F'|' -v name="${fault}" '$1 == name' <<< "${faults}")"
[[ -n "${line}" ]] || { echo "error: no fault ${fault}" >&2; exit 1; }
IFS='|' read -r _ file old new <<< "${line}"

copy="${BUILD:-build}/faults/${fault}"
rm -rf "${copy}"
mkdir -p "${copy}/dv"
cp -r "${root}/rtl" "${copy}/rtl"
cp -r "${root}/dv/formal" "${copy}/dv/formal"

OLD="${old}" NEW="${new}" python3 - "${copy}/rtl/${file}" << 'PY'
import os, sys
path = sys.argv[1]
text = open(path).read()
if text.count(os.environ["OLD"]) != 1:
    sys.exit(f"error: the fault text is not found once in {path}")
open(path, "w").write(text.replace(os.environ["OLD"], os.environ["NEW"]))
PY

FORMAL_ONLY="${proofs}" BUILD="${copy}/build" bash "${copy}/dv/formal/run.sh" || true
