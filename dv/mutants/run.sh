#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "$0")/../.." && pwd)"
table="${root}/dv/mutants/table.tsv"
lists="${root}/dv/mutants/lists"
out="${root}/build/mutants"
timeout_s="${MUTANT_TIMEOUT:-900}"
jobs="${MUTANT_JOBS:-4}"
update=0
check=0
ids=()

usage() {
  echo "usage: $0 [--update] [--table FILE] [-j N] ID... | all" >&2
  echo "       $0 --check [--table FILE] [-j N]" >&2
  exit 2
}

while [[ $# -gt 0 ]]; do
  case "$1" in
    --update) update=1 ;;
    --check) check=1 ;;
    --table) table="$(cd "$(dirname "$2")" && pwd)/$(basename "$2")"; shift ;;
    -j) jobs="$2"; shift ;;
    -*) usage ;;
    *) ids+=("$1") ;;
  esac
  shift
done
[[ "${jobs}" =~ ^[1-9][0-9]*$ ]] || usage
[[ ${check} -eq 1 || ${#ids[@]} -gt 0 ]] || usage
[[ ${check} -eq 0 || ${#ids[@]} -eq 0 ]] || usage
if [[ $(nproc) -lt ${jobs} ]]; then
  jobs=$(nproc)
fi

declare -A row_file row_line row_old row_new row_test row_status
order=()
while IFS=$'\t' read -r id file line old new _ _ test status; do
  [[ -z "${id}" || "${id}" == \#* || "${id}" == id ]] && continue
  order+=("${id}")
  row_file[${id}]="${file}"
  row_line[${id}]="${line}"
  row_old[${id}]="${old}"
  row_new[${id}]="${new}"
  row_test[${id}]="${test}"
  row_status[${id}]="${status}"
done < "${table}"

# ROW SELECTION
# A check runs the rows recorded as killed or equivalent. Waived rows are never run, and rows
# that have not been run yet wait until they are recorded.
skipped=()
if [[ ${check} -eq 1 ]]; then
  for id in "${order[@]}"; do
    if [[ "${row_status[${id}]}" == killed || "${row_status[${id}]}" == equivalent ]]; then
      ids+=("${id}")
    else
      skipped+=("${id}")
    fi
  done
elif [[ "${ids[0]}" == all ]]; then
  ids=()
  for id in "${order[@]}"; do
    if [[ "${row_status[${id}]}" == waived ]]; then
      skipped+=("${id}")
    else
      ids+=("${id}")
    fi
  done
fi
selected=()
for id in "${ids[@]}"; do
  [[ -n "${row_file[${id}]:-}" ]] || { echo "${id}: no such row" >&2; exit 2; }
  if [[ "${row_status[${id}]}" == waived && ${check} -eq 0 ]]; then
    [[ " ${skipped[*]} " == *" ${id} "* ]] || skipped+=("${id}")
  else
    selected+=("${id}")
  fi
done
ids=("${selected[@]}")

# Every entry of the work tree but rtl/ and build/ is linked, so only the copy of rtl/ differs.
prepare_copy() {
  local work="$1"
  rm -rf "${work}"
  mkdir -p "${work}/build/top/verilator"
  cp -r "${root}/rtl" "${work}/rtl"
  for entry in "${root}"/* "${root}"/.[!.]*; do
    case "$(basename "${entry}")" in
      rtl | build | .git) ;;
      *) ln -s "${entry}" "${work}/$(basename "${entry}")" ;;
    esac
  done
}

# TEST TARGETS
# unit-NAME is the unit bench. top-NAME runs the top-level tests of lists/NAME.txt, and builds
# only in the simulator unless a line of the list also asks for the second one. equiv compares
# the unit with its mutant, and lemma-ID proves lemma/ID.sv on the unchanged unit. Each copy
# builds in its own build folder, whatever BUILD the caller has set. The make calls get a longer
# SIM_TIMEOUT than the runner's own limit, so that a hang ends as a timeout and not as a kill.
unit_options=(BUILD=build SIM_TIMEOUT=$((timeout_s + 60)) UNIT_PLUSARGS=+stop_on_failure)

# The copies share the Verilator object cache and the top-level vector cache.
export CCACHE_DIR="${CCACHE_DIR:-${root}/build/ccache}"
vectors="${root}/build/vectors"

# A unit bench with a Verilator run builds in it only when the simulator passes, as
# make unit-NAME does. A bench stops at its first failed case, which is enough for a kill.
second_run() {
  [[ "$1" == unit-* && -f "${root}/dv/unit/${1#unit-}/verilator" ]]
}

# STAGE first builds for the simulator alone, and second also for Verilator.
build_test() {
  local work="$1" test="$2" stage="${3:-first}" simulator
  case "${test}" in
    equiv | lemma-*) ;;
    unit-*)
      if [[ "${stage}" == first ]]; then
        make -C "${work}" "${test}" "${unit_options[@]}" COMPILE_ONLY=1 SIM_ONLY=1
      else
        make -C "${work}" "${test}" "${unit_options[@]}" COMPILE_ONLY=1
      fi
      ;;
    top-*)
      if grep -q -E '^[^#]*[[:space:]]verilator([[:space:]]|$)' "${lists}/${test#top-}.txt"; then
        make -C "${work}" test-top BUILD=build COMPILE_ONLY=1
      else
        simulator="$(sed -n 's/^SIM_BATCH[[:space:]]*:\?=[[:space:]]*//p' "${work}/tools/tools.mk")"
        (cd "${work}" && "${simulator}" --compile dv/tb/tb_top.f tb_top)
      fi
      ;;
  esac
}

# STAGE first runs a unit bench in the simulator alone, and second runs all of make unit-NAME.
run_test() {
  local work="$1" test="$2" module="$3" stage="${4:-first}"
  case "${test}" in
    equiv)
      bash "${root}/dv/mutants/equiv.sh" "${root}" "${work}" "${module}" "${work}/equiv"
      ;;
    lemma-*)
      bash "${root}/dv/mutants/lemma.sh" "${root}" "${module}" \
        "${root}/dv/mutants/lemma/${test#lemma-}.sv" "${work}/lemma"
      ;;
    unit-*)
      if [[ "${stage}" == first ]]; then
        timeout "${timeout_s}" make -C "${work}" "${test}" "${unit_options[@]}" SIM_ONLY=1
      else
        timeout "${timeout_s}" make -C "${work}" "${test}" "${unit_options[@]}"
      fi
      ;;
    top-*)
      VECTORS="${vectors}" TEST_LIST="${lists}/${test#top-}.txt" JOBS=1 timeout "${timeout_s}" \
        make -C "${work}" test-top BUILD=build SIM_TIMEOUT=$((timeout_s + 60))
      ;;
  esac
}

valid_test() {
  case "$1" in
    equiv) true ;;
    lemma-*) [[ -f "${root}/dv/mutants/lemma/${1#lemma-}.sv" ]] ;;
    unit-*) [[ -d "${root}/dv/unit/${1#unit-}" ]] ;;
    top-*) [[ -f "${lists}/${1#top-}.txt" ]] ;;
    *) false ;;
  esac
}

# The test must pass on the unchanged RTL, or its kills mean nothing. The run builds for itself,
# so the build alone is only tried after a failure, to tell the two apart.
run_base() {
  local test="$1" work="${out}/base/$1" status
  prepare_copy "${work}"
  if run_test "${work}" "${test}" - second > "${work}/run.log" 2>&1; then
    status=passed
  elif ! build_test "${work}" "${test}" second > "${work}/build.log" 2>&1; then
    status=no-build
  else
    status=failed
  fi
  echo "${status}" > "${out}/results/base-${test}"
}

# A line that moved keeps its row when its old text is found exactly once in the file.
run_mutant() {
  local id="$1" work="${out}/$1" file="${row_file[$1]}" line="${row_line[$1]}"
  local test="${row_test[$1]}" status note="" matches result=0
  prepare_copy "${work}"

  # APPLY
  if [[ "$(sed -n "${line}p" "${work}/${file}")" != "${row_old[${id}]}" ]]; then
    matches="$(OLD_TEXT="${row_old[${id}]}" perl -ne 'print "$.\n" if $_ eq "$ENV{OLD_TEXT}\n"' \
      "${work}/${file}")"
    if [[ -z "${matches}" ]]; then
      echo "gone line ${line} no longer holds the old text" > "${out}/results/${id}"
      return
    elif [[ "$(wc -l <<< "${matches}")" -gt 1 ]]; then
      echo "gone the old text is on lines $(echo ${matches}), not on line ${line}" \
        > "${out}/results/${id}"
      return
    fi
    note="moved from line ${line} to ${matches}"
    line="${matches}"
  fi
  NEW_TEXT="${row_new[${id}]}" LINE="${line}" perl -i -pe '$_ = "$ENV{NEW_TEXT}\n" if $. == $ENV{LINE}' \
    "${work}/${file}"

  # RUN
  # A mutant that does not build, or that runs out of time, is not counted as killed. A
  # testbench watchdog fails the test, and that is a kill.
  if ! build_test "${work}" "${test}" > "${work}/build.log" 2>&1; then
    status=no-build
  elif [[ "${test}" == equiv || "${test}" == lemma-* ]]; then
    status=equivalent
    run_test "${work}" "${test}" "$(basename "${file}" .sv)" > "${work}/run.log" 2>&1 ||
      status=unproved
  else
    run_test "${work}" "${test}" - > "${work}/run.log" 2>&1 || result=$?
    if [[ ${result} -eq 0 ]] && second_run "${test}"; then
      if ! build_test "${work}" "${test}" second >> "${work}/build.log" 2>&1; then
        echo "no-build ${note}" > "${out}/results/${id}"
        return
      fi
      run_test "${work}" "${test}" - second >> "${work}/run.log" 2>&1 || result=$?
    fi
    case "${result}" in
      0) status=survived ;;
      124) status=timeout ;;
      *) status=killed ;;
    esac
  fi
  echo "${status} ${note}" > "${out}/results/${id}"
}

set_status() {
  local id="$1" status="$2" updated
  updated="$(mktemp)"
  awk -F'\t' -v OFS='\t' -v id="${id}" -v status="${status}" \
    '$1 == id { $9 = status } { print }' "${table}" > "${updated}"
  cat "${updated}" > "${table}"
  rm -f "${updated}"
}

# POOL
start_seconds=${SECONDS}
rm -rf "${out}/results" "${out}/base"
mkdir -p "${out}/results"
tests=()
tasks=()
for id in "${ids[@]}"; do
  test="${row_test[${id}]}"
  if ! valid_test "${test}"; then
    echo "no-test no unit bench or list named '${test}'" > "${out}/results/${id}"
    continue
  fi
  if [[ "${test}" == unit-* || "${test}" == top-* ]]; then
    [[ " ${tests[*]} " == *" ${test} "* ]] || tests+=("${test}")
  fi
  tasks+=("mutant ${id}")
done
for test in "${tests[@]}"; do
  tasks=("base ${test}" "${tasks[@]}")
done

# The proofs are the longest runs, so they start first.
proofs=()
others=()
for task in "${tasks[@]}"; do
  read -r kind name <<< "${task}"
  if [[ "${kind}" == mutant && "${row_test[${name}]}" =~ ^(equiv|lemma-) ]]; then
    proofs+=("${task}")
  else
    others+=("${task}")
  fi
done
tasks=("${proofs[@]}" "${others[@]}")

running=0
for task in "${tasks[@]}"; do
  read -r kind name <<< "${task}"
  if [[ "${kind}" == base ]]; then
    run_base "${name}" &
  else
    run_mutant "${name}" &
  fi
  running=$((running + 1))
  if [[ ${running} -ge ${jobs} ]]; then
    wait -n || true
    running=$((running - 1))
  fi
done
wait

# RESULTS
passed=0
failed=0
for id in "${ids[@]}"; do
  status=lost
  note="the run left no result"
  if [[ -f "${out}/results/${id}" ]]; then
    read -r status note < "${out}/results/${id}" || true
  fi
  test="${row_test[${id}]}"
  base=passed
  if [[ "${test}" == unit-* || "${test}" == top-* ]]; then
    base="$(cat "${out}/results/base-${test}" 2> /dev/null || echo lost)"
  fi
  if [[ "${base}" != passed && "${status}" == killed ]]; then
    status=untested
    note="${test} ${base} without the mutant, see ${out}/base/${test}"
  fi
  if [[ ${check} -eq 0 || ( "${status}" != killed && "${status}" != equivalent ) ]]; then
    echo -e "${id}\t${status}\t${test}${note:+\t${note}}"
  fi
  if [[ ${update} -eq 1 && "${row_status[${id}]}" != waived && "${status}" != untested &&
    "${status}" != no-test && "${status}" != lost ]]; then
    set_status "${id}" "${status}"
  fi
  if [[ "${status}" == killed || "${status}" == equivalent ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
if [[ ${check} -eq 0 ]]; then
  for id in "${skipped[@]}"; do
    echo -e "${id}\t${row_status[${id}]}\tnot run"
  done
  echo "mutant runs took $((SECONDS - start_seconds)) s with ${jobs} at once"
fi
echo "mutants: ${passed} passed, ${failed} failed, ${#skipped[@]} skipped"
[[ ${check} -eq 0 || ${failed} -eq 0 ]]
