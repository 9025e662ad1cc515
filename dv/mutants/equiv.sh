#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 GOLD_ROOT GATE_ROOT MODULE WORK_DIR" >&2
  exit 2
}
[[ $# -eq 4 ]] || usage

gold_root="$(cd "$1" && pwd)"
gate_root="$(cd "$2" && pwd)"
module="$3"
mkdir -p "$4"
work="$(cd "$4" && pwd)"
jobs="${EQUIV_JOBS:-2}"
timeout_s="${EQUIV_TIMEOUT:-600}"

for tool in yosys eqy sby yosys-abc; do
  command -v "${tool}" > /dev/null || { echo "error: ${tool} is not on PATH" >&2; exit 3; }
done
# ABC hangs on a long TMPDIR.
export TMPDIR=/tmp

# BOXES
# A unit may keep submodules as black box cells, named one a line in equiv/MODULE.boxes, to
# save the proofs of their partitions. A box is only sound when its source is the same on both
# sides, so the file that defines it must not differ.
boxes=()
box_list="${gold_root}/dv/mutants/equiv/${module}.boxes"
if [[ -f "${box_list}" ]]; then
  while read -r box _; do
    [[ -z "${box}" || "${box}" == \#* ]] && continue
    source="$(grep -l -E "^module ${box}\b" "${gold_root}"/rtl/*.sv || true)"
    [[ "$(wc -w <<< "${source}")" -eq 1 ]] || { echo "equiv: no single file defines ${box}"; exit 1; }
    if ! cmp -s "${source}" "${gate_root}/rtl/$(basename "${source}")"; then
      echo "equiv: ${box} differs between the sides and cannot be a box"
      exit 1
    fi
    boxes+=(--blackboxed-module "${box}")
  done < "${box_list}"
fi

# Every other submodule that the unit instantiates from a file that both sides hold unchanged
# is a box as well. Its inputs are still proved equal, and the same source then gives the same
# outputs, so only the proofs of its inner partitions are saved.
unit_file="$(grep -l -E "^module ${module}\b" "${gold_root}"/rtl/*.sv || true)"
[[ "$(wc -w <<< "${unit_file}")" -eq 1 ]] || { echo "equiv: no single file defines ${module}"; exit 1; }
children="$(sed -n -E 's/^[[:space:]]*(rwb_[a-z0-9_]+)[[:space:]]*(#|u_).*/\1/p' "${unit_file}" | sort -u)"
for child in ${children}; do
  [[ " ${boxes[*]:-} " == *" ${child} "* ]] && continue
  source="$(grep -l -E "^module ${child}\b" "${gold_root}"/rtl/*.sv || true)"
  if [[ "$(wc -w <<< "${source}")" -eq 1 ]] &&
    cmp -s "${source}" "${gate_root}/rtl/$(basename "${source}")"; then
    boxes+=(--blackboxed-module "${child}")
  fi
done
echo "equiv: boxes ${boxes[*]:-none}"

# READ
# Each side is read from its own tree with the shipped file lists and flattened, with the
# register file models in place and their arrays mapped to flops. The SRAM model checks for
# unknowns, which the frontend rejects, so it stays a black box cell on both sides. The nested
# loops of the decode units pass the frontend's default unroll limit.
for side in gold gate; do
  root="${gold_root}"
  [[ "${side}" == gate ]] && root="${gate_root}"
  sed -e 's/\s*\(#\|\/\/\).*//' -e '/^\s*$/d' -e "s|^|${root}/|" \
    "${root}/rtl/rwb_pdcch_top.f" "${root}/rtl/macros/fakeram_models.f" > "${work}/${side}.f"
  cat > "${work}/${side}.ys" << EOF
read_slang -f ${work}/${side}.f --top ${module} --blackboxed-module rwb_fakeram_model ${boxes[*]:-} --unroll-limit=1000000
hierarchy -top ${module}
proc
flatten
memory -nomap
memory_map
opt_clean
chformal -remove
write_rtlil ${work}/${side}.il
EOF
  if ! yosys -q -l "${work}/${side}.log" "${work}/${side}.ys" > /dev/null 2>&1; then
    tail -n 20 "${work}/${side}.log"
    echo "equiv: reading ${side} failed, see ${work}/${side}.log"
    exit 1
  fi
done

# MATCH
# eqy pairs nets by name and bit index. A net whose shape differs between the sides, such as
# an array with another number of entries, would pair unrelated bits, so it is left unpaired
# and proved inside the partitions that read it.
shapes() {
  awk -v top="${module}" '$1 == "module" { inside = (substr($2, 2) == top) }
    inside && $1 == "wire" && $NF ~ /^\\/ {
    shape = ""
    for (i = 2; i < NF; i++) {
      if ($i == "input" || $i == "output" || $i == "inout") { i++; continue }
      shape = shape " " $i
    }
    print substr($NF, 2) "\t" shape
  }' "$1" | LC_ALL=C sort
}
shapes "${work}/gold.il" > "${work}/gold.shapes"
shapes "${work}/gate.il" > "${work}/gate.shapes"
LC_ALL=C join -t $'\t' "${work}/gold.shapes" "${work}/gate.shapes" |
  awk -F'\t' '$2 != $3 { print $1 }' > "${work}/unmatched.txt"

# CONFIG
# Every partition is proved by PDR, which is unbounded. eqy's sat strategy is not used: with
# its flags, a partition that holds a register has no initial state, so its base case passes
# whatever the logic. A hint file for the unit adds rules for faults that need a larger
# partition.
hints="${gold_root}/dv/mutants/equiv/${module}.eqy"
{
  echo "[gold]"
  echo "read_rtlil ${work}/gold.il"
  echo "[gate]"
  echo "read_rtlil ${work}/gate.il"
  echo "[match ${module}]"
  while read -r name; do
    pattern="$(sed 's/[^A-Za-z0-9_]/\\&/g' <<< "${name}")"
    echo "gold-nomatch ${pattern}"
    echo "gate-nomatch ${pattern}"
  done < "${work}/unmatched.txt"
  if [[ -f "${hints}" ]]; then
    cat "${hints}"
  fi
  # One partition a net rather than a bit, for fewer runs
  echo "[collect ${module}]"
  echo "join *"
  echo "[strategy pdr]"
  echo "use sby"
  echo "engine abc pdr"
  echo "timeout ${timeout_s}"
} > "${work}/equiv.eqy"

# PROOF
(cd "${work}" && eqy -f -j "${jobs}" -d eqy equiv.eqy) > "${work}/eqy.log" 2>&1 || true
if [[ -f "${work}/eqy/PASS" ]] && grep -q "DONE (PASS" "${work}/eqy.log"; then
  echo "equiv: ${module} equivalent"
  exit 0
fi
grep -E "Failed to prove|ERROR|DONE" "${work}/eqy.log" | tail -n 10 || true
echo "equiv: ${module} not proved equivalent, see ${work}/eqy.log"
exit 1
