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

for tool in yosys yosys-abc; do
  command -v "${tool}" > /dev/null || { echo "error: ${tool} is not on PATH" >&2; exit 3; }
done

run_yosys() {
  local name="$1"
  if ! yosys -q -l "${work}/${name}.log" "${work}/${name}.ys" > /dev/null 2>&1; then
    tail -n 20 "${work}/${name}.log"
    echo "equiv: ${name} failed, see ${work}/${name}.log"
    exit 1
  fi
}

# READ
# Each side is read from its own tree with the shipped file lists and flattened, with the
# register file models in place so that both sides hold the same memories. The SRAM model
# checks for unknowns, which the frontend rejects, so it is a black box. Each side then gets
# its own free read data, which can only make a proof fail.
for side in gold gate; do
  root="${gold_root}"
  [[ "${side}" == gate ]] && root="${gate_root}"
  sed -e 's/\s*\(#\|\/\/\).*//' -e '/^\s*$/d' -e "s|^|${root}/|" \
    "${root}/rtl/rwb_pdcch_top.f" "${root}/rtl/macros/fakeram_models.f" > "${work}/${side}.f"
  cat > "${work}/${side}.ys" << EOF
read_slang -f ${work}/${side}.f --top ${module} --blackboxed-module rwb_fakeram_model
hierarchy -top ${module}
cutpoint -blackbox
proc
flatten
rename ${module} ${side}
write_rtlil ${work}/${side}.il
EOF
  run_yosys "${side}"
done

# MITER
# Both sides start from the same all-zero state, and every input is free, reset included.
# Undriven bits become zero on both sides alike.
cat > "${work}/miter.ys" << EOF
read_rtlil ${work}/gold.il
read_rtlil ${work}/gate.il
chformal -remove
memory -nomap
memory_map
opt_clean
miter -equiv -flatten gold gate miter
hierarchy -top miter
async2sync
techmap
opt -fast
setundef -undriven -zero
setundef -init -zero
opt -fast
dffunmap
opt_clean
aigmap
write_aiger -zinit ${work}/miter.aig
EOF
run_yosys miter

# PROOF
(cd "${work}" && yosys-abc -c "read_aiger miter.aig; print_stats; dprove") > "${work}/abc.log" 2>&1 \
  || true
if grep -q "Networks are equivalent" "${work}/abc.log"; then
  echo "equiv: ${module} equivalent"
  exit 0
fi
tail -n 5 "${work}/abc.log"
echo "equiv: ${module} not proved equivalent, see ${work}/abc.log"
exit 1
