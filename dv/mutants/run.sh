#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
table="${root}/dv/mutants/table.tsv"
timeout_s="${MUTANT_TIMEOUT:-900}"
update=0
ids=()

while [[ $# -gt 0 ]]; do
  case "$1" in
    --update) update=1 ;;
    --table) table="$(cd "$(dirname "$2")" && pwd)/$(basename "$2")"; shift ;;
    *) ids+=("$1") ;;
  esac
  shift
done
if [[ ${#ids[@]} -eq 0 ]]; then
  echo "usage: $0 [--update] [--table FILE] ID... | all" >&2
  exit 2
fi
if [[ "${ids[0]}" == all ]]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ && $1 != "id" && NF { print $1 }' "${table}")
fi

# Every entry of the work tree but rtl/ and build/ is linked, so only the copy of rtl/ differs.
prepare_copy() {
  local work="$1"
  rm -rf "${work}"
  mkdir -p "${work}"
  cp -r "${root}/rtl" "${work}/rtl"
  for entry in "${root}"/* "${root}"/.[!.]*; do
    case "$(basename "${entry}")" in
      rtl | build | .git) ;;
      *) ln -s "${entry}" "${work}/$(basename "${entry}")" ;;
    esac
  done
}

set_status() {
  local id="$1" status="$2" updated
  updated="$(mktemp)"
  awk -F'\t' -v OFS='\t' -v id="${id}" -v status="${status}" \
    '$1 == id { $9 = status } { print }' "${table}" > "${updated}"
  cat "${updated}" > "${table}"
  rm -f "${updated}"
}

for id in "${ids[@]}"; do
  row="$(awk -F'\t' -v id="${id}" '$1 == id' "${table}")"
  if [[ -z "${row}" ]]; then
    echo "${id}: no such row" >&2
    exit 2
  fi
  IFS=$'\t' read -r _ file line old new _ _ test _ <<< "${row}"
  work="${root}/build/mutants/${id}"
  prepare_copy "${work}"

  # APPLY
  current="$(sed -n "${line}p" "${work}/${file}")"
  if [[ "${current}" != "${old}" ]]; then
    status=gone
  else
    NEW_TEXT="${new}" LINE="${line}" perl -i -pe '$_ = "$ENV{NEW_TEXT}\n" if $. == $ENV{LINE}' \
      "${work}/${file}"

    # RUN
    # A mutant that does not build, or that runs out of time, is not counted as killed.
    if ! make -C "${work}" "${test}" COMPILE_ONLY=1 > "${work}/build.log" 2>&1; then
      status=no-build
    else
      result=0
      timeout "${timeout_s}" make -C "${work}" "${test}" > "${work}/run.log" 2>&1 || result=$?
      case "${result}" in
        0) status=survived ;;
        124) status=timeout ;;
        *) status=killed ;;
      esac
    fi
  fi

  echo -e "${id}\t${status}"
  if [[ ${update} -eq 1 ]]; then
    set_status "${id}" "${status}"
  fi
done
