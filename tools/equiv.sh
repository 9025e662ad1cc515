#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 UNIT NETLIST STAGES OUT_DIR 'LIBERTY_FILES' 'SOURCES'" >&2
  exit 2
}

[ $# -eq 6 ] || usage
unit=$1
netlist=$2
stages=$3
out=$4
libs=$5
sources=$6
budget=${EQUIV_BUDGET_S:-3600}

for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "error: $tool is not on PATH" >&2; exit 3; }
done
[ -f "$netlist" ] || { echo "error: no netlist $netlist" >&2; exit 3; }
[ -d "$stages" ] || { echo "error: no stages $stages" >&2; exit 3; }

# INPUTS
# The checker refuses a path through a symbolic link and inputs in its working folder, so it
# runs in the real folder with its inputs one folder below.
mkdir -p "$out"
out=$(realpath "$out")
rm -rf "$out/in" "$out/job.yaml" "$out/equiv.log" "$out/report.json"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"
cp -r "$(realpath "$stages")" "$out/in/stages"

lib_args=()
lib_list=()
for lib in $libs; do
  lib_args+=(--lib "$(realpath "$lib")")
  lib_list+=("'$(realpath "$lib")'")
done

# REFERENCE
# shellcheck disable=SC2086
gatesyn ref --top "$unit" "${lib_args[@]}" --ignore-assertions -y "$(realpath rtl)" \
  --findings "$out/in/findings.txt" -o "$out/in/ref.v" $sources > "$out/ref.log" 2>&1 ||
  { tail -n 20 "$out/ref.log"; echo "error: no reference for $unit" >&2; exit 1; }

# JOB
# An x of the source lets any value pass only where the findings say the text leaves it open.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$out/in/findings.txt"; then
  golden_x=dont_care
fi
libraries=$(IFS=,; echo "${lib_list[*]}")
cat > "$out/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libraries]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'equiv.log'
budget_wall_s: $budget
EOF

# CHECK
# Only exit 0 is a proof. 1 is a difference, 2 no answer, and higher codes a refused input.
cd "$out"
set +e
eqcheck --config job.yaml > eqcheck.out 2>&1
status=$?
set -e
tail -n 5 eqcheck.out
case $status in
  0) echo "equiv $unit: equivalent" ;;
  1) echo "equiv $unit: NOT equivalent" ;;
  2) echo "equiv $unit: no answer" ;;
  *) echo "equiv $unit: the checker refused the job or could not run (exit $status)" ;;
esac
exit $status
