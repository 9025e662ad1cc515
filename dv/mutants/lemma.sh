#!/usr/bin/env bash
set -euo pipefail

usage() {
  echo "usage: $0 ROOT MODULE BIND_FILE WORK_DIR" >&2
  exit 2
}
[[ $# -eq 4 ]] || usage

root="$(cd "$1" && pwd)"
module="$2"
bind_file="$(cd "$(dirname "$3")" && pwd)/$(basename "$3")"
mkdir -p "$4"
work="$(cd "$4" && pwd)"
lemma="$(cd "$(dirname "$0")" && pwd)/lemma/reset_unread.sv"

command -v sby > /dev/null || { echo "error: sby is not on PATH" >&2; exit 3; }

# A lemma may keep submodules of the unit as black boxes, named one a line in a .boxes file
# beside it. Their outputs are free, so the lemma then holds whatever they do.
boxes=()
box_list="${bind_file%.sv}.boxes"
if [[ -f "${box_list}" ]]; then
  while read -r box _; do
    [[ -z "${box}" || "${box}" == \#* ]] && continue
    boxes+=(--blackboxed-module "${box}")
  done < "${box_list}"
fi

# The RAM models are black boxes, so the lemma holds for any read data.
sed -e 's/\s*\(#\|\/\/\).*//' -e '/^\s*$/d' -e "s|^|${root}/|" \
  "${root}/rtl/rwb_pdcch_top.f" "${root}/rtl/macros/fakeram_models.f" > "${work}/design.f"
cat > "${work}/lemma.sby" << EOF
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f ${work}/design.f --top ${module} --blackboxed-module rwb_fakeram_model ${boxes[*]:-} --unroll-limit=1000000 ${lemma} ${bind_file}
hierarchy -top ${module}
cutpoint -blackbox
prep -top ${module}
async2sync
EOF

if (cd "${work}" && sby -f lemma.sby > sby.log 2>&1) && grep -q "DONE (PASS" "${work}/sby.log"; then
  echo "lemma: $(basename "${bind_file}" .sv) holds in ${module}"
  exit 0
fi
tail -n 5 "${work}/sby.log"
echo "lemma: $(basename "${bind_file}" .sv) not proved, see ${work}/sby.log"
exit 1
