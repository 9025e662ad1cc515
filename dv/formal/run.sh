#!/usr/bin/env bash
set -euo pipefail
# Cut wire names hold wildcards for the formal front end, never for the shell.
set -f

root="$(cd "$(dirname "$0")/../.." && pwd)"
here="${root}/dv/formal"
# A fault copy of rtl/ is proved in place of the design (see faults.sh).
rtl="${FORMAL_RTL:-${root}/rtl}"
mkdir -p "${BUILD:-build}/formal"
build="$(cd "${BUILD:-build}/formal" && pwd)"
timeout_s="${FORMAL_TIMEOUT:-3000}"
parallel="${FORMAL_JOBS:-$(nproc)}"
only="${FORMAL_ONLY:-}"
# A fault run needs no reachability run.
tasks="prove cover"
[[ -z "${FORMAL_PROVE_ONLY:-}" ]] || tasks="prove"

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla; do
  command -v "${tool}" > /dev/null || { echo "error: ${tool} is not on PATH" >&2; exit 1; }
done

# PROOF TABLE
# name | top | parameters | design files | formal files | prove engine, with the induction depth
# for smtbmc, or bmc and the depth for a bounded proof | cover depth | wires cut to free values
start="rwb_formal_start.sv"
fifo="${start} rwb_stream_order.sv rwb_fifo_props.sv rwb_fifo_inv.sv rwb_fifo_bind.sv"
table="\
fifo_d2|rwb_fifo|WIDTH=8 DEPTH=2|rwb_fifo.sv|${fifo}|abc pdr|8
fifo_d4|rwb_fifo|WIDTH=8 DEPTH=4|rwb_fifo.sv|${fifo}|abc pdr|10
fifo_d5|rwb_fifo|WIDTH=8 DEPTH=5|rwb_fifo.sv|${fifo}|abc pdr|12
skid_buffer|rwb_skid_buffer|WIDTH=8|rwb_skid_buffer.sv|\
${start} rwb_stream_order.sv rwb_skid_buffer_props.sv|abc pdr|8
reset_sync|rwb_reset_sync||rwb_reset_sync.sv|${start} rwb_reset_sync_props.sv|abc pdr|8
regs|rwb_regs||rwb_pkg.sv rwb_regs.sv|${start} rwb_regs_props.sv|abc pdr|10
result_writer|rwb_result_writer||rwb_pkg.sv rwb_fifo.sv rwb_result_writer.sv|\
${start} rwb_fifo_props.sv rwb_fifo_inv.sv rwb_result_writer_props.sv \
rwb_result_writer_env.sv|smtbmc yices 4|24
osd_basis|rwb_osd_basis|MsgRows=4|rwb_pkg.sv rwb_osd_basis.sv|\
${start} rwb_osd_basis_props.sv rwb_osd_basis_bind.sv|smtbmc yices 3|12
osd|rwb_osd|MsgRows=4|rwb_pkg.sv rwb_reliability_sort.sv rwb_osd_columns.sv rwb_osd_basis.sv \
rwb_osd_score.sv rwb_osd.sv|${start} rwb_osd_basis_props.sv rwb_osd_env.sv rwb_osd_props.sv \
rwb_osd_bind.sv|smtbmc bitwuzla 3|46|col_osd_params_valid col_osd_params col_osd_ready col_osd_column \
col_osd_hits col_osd_constant read_llr osd_sort_mag sort_osd_rank_pos sort_osd_done_valid \
osd_sort_mag_ready
list|rwb_list_env|NLog2=5|rwb_pkg.sv rwb_ram_1r1w.sv rwb_node_sequencer.sv rwb_list_decoder.sv \
rwb_node_prep.sv rwb_node_end.sv rwb_list_manager.sv|${start} rwb_clone_contract_props.sv \
rwb_list_env.sv rwb_node_prep_env.sv rwb_list_manager_props.sv rwb_list_invariant_props.sv \
rwb_list_decoder_props.sv rwb_list_reject_props.sv|\
bmc smtbmc bitwuzla 22|27|\
u_list_decoder.lane_out u_list_manager.u_node_prep.hard_p2 u_list_manager.u_node_prep.magnitude_p2 \
u_list_manager.u_node_prep.sorted_magnitude u_list_manager.u_node_prep.sorted_onehot \
u_list_manager.child_metric u_list_manager.end_lm_dead
list_lanes|rwb_list_lanes_env||rwb_pkg.sv rwb_node_prep.sv rwb_node_end.sv rwb_list_manager.sv|\
${start} rwb_list_lanes_env.sv rwb_node_prep_env.sv rwb_list_lanes_props.sv rwb_list_manager_inv.sv \
rwb_list_lanes_inv.sv rwb_list_reject_props.sv|\
smtbmc bitwuzla 2|36|u_list_manager.u_node_prep.hard_p2 u_list_manager.u_node_prep.magnitude_p2 \
u_list_manager.u_node_prep.sorted_magnitude u_list_manager.u_node_prep.sorted_onehot \
u_list_manager.child_metric u_list_manager.end_lm_dead u_list_manager.end_lm_lane_dead
list_lanes_joined|rwb_list_lanes_joined_env|NLog2=5|rwb_pkg.sv rwb_ram_1r1w.sv \
rwb_node_sequencer.sv rwb_list_decoder.sv rwb_node_prep.sv rwb_node_end.sv rwb_list_manager.sv|\
${start} rwb_clone_contract_props.sv rwb_list_lanes_joined_env.sv rwb_node_prep_env.sv \
rwb_list_lanes_props.sv rwb_list_reject_props.sv|bmc smtbmc bitwuzla 23|23|\
u_list_decoder.lane_out u_list_manager.u_node_prep.hard_p2 u_list_manager.u_node_prep.magnitude_p2 \
u_list_manager.u_node_prep.sorted_magnitude u_list_manager.u_node_prep.sorted_onehot \
u_list_manager.child_metric u_list_manager.end_lm_dead u_list_manager.end_lm_lane_dead
list_pointer|rwb_list_pointer_env||rwb_pkg.sv rwb_ram_1r1w.sv rwb_node_sequencer.sv \
rwb_list_decoder.sv|${start} rwb_clone_contract_props.sv rwb_node_sequencer_props.sv \
rwb_list_decoder_props.sv rwb_list_pointer_env.sv|smtbmc bitwuzla 3|18|u_list_decoder.lane_out \
u_list_decoder.beta_q* u_list_decoder.decision_q
list_pointer_lanes|rwb_list_pointer_lanes_env||rwb_pkg.sv rwb_ram_1r1w.sv rwb_node_sequencer.sv \
rwb_list_decoder.sv|${start} rwb_clone_contract_props.sv rwb_node_sequencer_props.sv \
rwb_list_decoder_props.sv rwb_list_pointer_lanes_props.sv rwb_list_pointer_lanes_env.sv|\
smtbmc bitwuzla 3|20|u_list_decoder.lane_out u_list_decoder.beta_effective* \
u_list_decoder.source_lower_e* u_list_decoder.source_upper_e* u_list_decoder.channel_group*
list_root_lanes|rwb_list_pointer_lanes_root_env||rwb_pkg.sv rwb_ram_1r1w.sv rwb_node_sequencer.sv \
rwb_list_decoder.sv|${start} rwb_clone_contract_props.sv rwb_node_sequencer_props.sv \
rwb_list_pointer_lanes_root_props.sv rwb_list_pointer_lanes_root_env.sv|smtbmc bitwuzla 1|16|\
u_list_decoder.lane_out u_list_decoder.beta_q* u_list_decoder.decision_q \
u_list_decoder.source_lower_e* u_list_decoder.source_upper_e* u_list_decoder.channel_group*
list_manager|rwb_list_manager_env||rwb_pkg.sv rwb_node_prep.sv rwb_node_end.sv \
rwb_list_manager.sv|${start} rwb_list_manager_env.sv rwb_node_prep_env.sv rwb_list_manager_props.sv \
rwb_list_manager_inv.sv rwb_list_reject_props.sv|smtbmc bitwuzla 2|24|u_list_manager.u_node_prep.hard_p2 \
u_list_manager.u_node_prep.magnitude_p2 u_list_manager.u_node_prep.sorted_magnitude \
u_list_manager.u_node_prep.sorted_onehot u_list_manager.child_metric u_list_manager.ahead \
u_list_manager.child_rank u_list_manager.end_lm_dead
list_manager_lanes|rwb_list_manager_lane_env||rwb_pkg.sv rwb_node_prep.sv rwb_node_end.sv \
rwb_list_manager.sv|${start} rwb_list_manager_lane_env.sv rwb_node_prep_env.sv \
rwb_list_manager_props.sv rwb_list_manager_inv.sv rwb_list_manager_lane_props.sv \
rwb_list_manager_lane_inv.sv rwb_list_reject_props.sv|smtbmc bitwuzla 2|24|u_list_manager.u_node_prep.hard_p2 \
u_list_manager.u_node_prep.magnitude_p2 u_list_manager.u_node_prep.sorted_magnitude \
u_list_manager.u_node_prep.sorted_onehot u_list_manager.child_metric
budget_origin|rwb_budget_origin_env||rwb_pkg.sv rwb_budget_origin.sv|\
${start} rwb_budget_origin_props.sv rwb_budget_origin_env.sv|smtbmc yices 2|12
record_once|rwb_scheduler||rwb_pkg.sv rwb_pbch_rom.sv rwb_sched_dispatch.sv rwb_budget_origin.sv \
rwb_pbch_payload.sv rwb_sched_collect.sv rwb_scheduler.sv|${start} rwb_record_once_props.sv rwb_record_once_bind.sv|smtbmc yices 3|40
record_path|rwb_record_env||rwb_pkg.sv rwb_pbch_rom.sv rwb_ram_1p.sv rwb_fifo.sv rwb_sched_dispatch.sv \
rwb_budget_origin.sv rwb_pbch_payload.sv rwb_sched_collect.sv rwb_scheduler.sv rwb_result_buffer.sv rwb_dup_filter.sv rwb_osd_queue.sv|\
${start} rwb_record_macro_stub.sv rwb_fifo_inv.sv rwb_record_once_props.sv \
rwb_record_update_props.sv rwb_record_env.sv rwb_record_env_bind.sv rwb_record_update_bind.sv|smtbmc yices 3|28|\
u_result_buffer.half_read_data u_dup_filter.g_key*.record u_osd_queue.head_q u_osd_queue.fits_q
record_once_adaptive|rwb_scheduler||rwb_pkg.sv rwb_pbch_rom.sv rwb_sched_dispatch.sv rwb_budget_origin.sv \
rwb_pbch_payload.sv rwb_sched_collect.sv rwb_scheduler.sv|${start} rwb_record_once_props.sv rwb_record_adaptive_bind.sv|\
smtbmc bitwuzla 3|40
record_path_adaptive|rwb_record_env||rwb_pkg.sv rwb_pbch_rom.sv rwb_ram_1p.sv rwb_fifo.sv rwb_sched_dispatch.sv \
rwb_budget_origin.sv rwb_pbch_payload.sv rwb_sched_collect.sv rwb_scheduler.sv rwb_result_buffer.sv rwb_dup_filter.sv \
rwb_osd_queue.sv|${start} rwb_record_macro_stub.sv rwb_fifo_inv.sv rwb_record_once_props.sv \
rwb_record_update_props.sv rwb_record_env.sv rwb_record_adaptive_env_bind.sv \
rwb_record_update_bind.sv|smtbmc bitwuzla 3|28|\
u_result_buffer.half_read_data u_dup_filter.g_key*.record u_osd_queue.head_q u_osd_queue.fits_q
osd_queue|rwb_osd_queue||rwb_pkg.sv rwb_pbch_rom.sv rwb_fifo.sv rwb_pbch_payload.sv rwb_osd_queue.sv|\
${start} rwb_fifo_inv.sv rwb_osd_queue_props.sv rwb_osd_queue_bind.sv|smtbmc yices 2|12|\
queue_out_data pending_q member_wait_q member_mask_q member_leader_q result_q result_payload_q"

# ONE PROOF
# Leaves one line per task in the proof folder: name, task, engine, verdict, seconds, detail.
run_proof() {
  local name="$1" top="$2" parameters="$3" design="$4" extras="$5" prover="$6" cover_depth="$7"
  local cuts="$8"
  local work="${build}/${name}"
  local sources=() options=() induction="" bound="" cut_script="" file parameter wire
  rm -rf "${work}"
  mkdir -p "${work}"

  for file in ${design}; do sources+=("${rtl}/${file}"); done
  for file in ${extras}; do sources+=("${here}/${file}"); done

  for parameter in ${parameters}; do options+=(-G "${parameter}"); done
  if [[ "${prover}" =~ ^(smtbmc\ [a-z]+)\ ([0-9]+)$ ]]; then
    prover="${BASH_REMATCH[1]}"
    induction="${BASH_REMATCH[2]}"
  elif [[ "${prover}" =~ ^bmc\ (smtbmc\ [a-z]+)\ ([0-9]+)$ ]]; then
    prover="${BASH_REMATCH[1]}"
    bound="${BASH_REMATCH[2]}"
  fi

  # A fault run may ask for a bounded run in place of the row's engine, so that it gets a trace.
  if [[ -n "${FORMAL_BOUND:-}" ]]; then
    bound="${FORMAL_BOUND}"
    induction=""
    [[ "${prover}" == smtbmc* ]] || prover="smtbmc yices"
  fi

  local prove_mode=prove
  [[ -z "${bound}" ]] || prove_mode=bmc

  # A cut wire becomes a free value, and the logic that only fed it is dropped before prep.
  if [[ -n "${cuts}" ]]; then
    cut_script="proc"$'\n'"cutpoint"
    for wire in ${cuts}; do cut_script+=" w:${wire}"; done
    cut_script+=$'\n'"opt_clean"
  fi

  # MODEL
  # The design is read, cut and prepared once, and both tasks read the prepared model, so the
  # proof and its reachability run see the same netlist.
  cat > "${work}/model.ys" << YS
read_slang --unroll-limit=1000000 --no-implicit-memories --top ${top} ${options[*]} ${sources[*]}
${cut_script}
prep -top ${top}
async2sync
write_rtlil model.il
YS

  : > "${work}/result"
  local task engine begin end verdict=PASS detail=""
  begin="$(date +%s.%N)"
  (cd "${work}" && yosys -q -l model.log model.ys > /dev/null 2>&1) || verdict=ERROR
  [[ -s "${work}/model.il" ]] || verdict=ERROR
  end="$(date +%s.%N)"
  [[ "${verdict}" == PASS ]] || detail="the design did not read, see ${work}/model.log"
  printf '%s|model|read, prep|%s|%s|%s\n' "${name}" "${verdict}" \
    "$(awk -v begin="${begin}" -v end="${end}" 'BEGIN { printf "%.1f", end - begin }')" \
    "${detail}" >> "${work}/result"
  local model_verdict="${verdict}"

  cat > "${work}/${name}.sby" << SBY
[tasks]
prove
cover

[options]
prove: mode ${prove_mode}
${bound:+prove: depth ${bound}}
${induction:+prove: depth ${induction}}
cover: mode cover
cover: depth ${cover_depth}
timeout ${timeout_s}

[engines]
prove: ${prover}
cover: smtbmc yices

[script]
read_rtlil model.il

[files]
${work}/model.il
SBY

  for task in ${tasks}; do
    engine="${prover}${induction:+ k=${induction}}${bound:+ bmc ${bound}}"
    [[ "${task}" == cover ]] && engine="smtbmc bmc ${cover_depth}"
    if [[ "${model_verdict}" != PASS ]]; then
      printf '%s|%s|%s|ERROR|0.0|no model\n' "${name}" "${task}" "${engine}" >> "${work}/result"
      continue
    fi
    begin="$(date +%s.%N)"
    (cd "${work}" && sby -f "${name}.sby" "${task}" > "${task}.log" 2>&1) || true
    end="$(date +%s.%N)"
    verdict="$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "${work}/${task}.log" | tail -n 1)"
    detail=""
    case "${verdict}" in
      PASS) ;;
      FAIL)
        detail="$(grep -o -E '(Assert failed in|Unreached cover statement at) .*' \
          "${work}/${task}.log" | sed 's/.*: //' | sort -u | tr '\n' ' ' || true)"
        ;;
      UNKNOWN | TIMEOUT)
        detail="$(grep -o -E 'Assert failed in .*' "${work}/${task}.log" | sed 's/.*: //' |
          sort -u | tr '\n' ' ' || true)"
        detail="${verdict,,}${detail:+, induction fails on ${detail}}"
        verdict=UNDECIDED
        ;;
      *)
        # A run that gave no verdict is an error, not a failed proof, so a fault copy that does
        # not build is never counted as found.
        detail="sby ${verdict:-gave no verdict}, see ${work}/${task}.log"
        verdict=ERROR
        ;;
    esac
    printf '%s|%s|%s|%s|%s|%s\n' "${name}" "${task}" "${engine}" "${verdict}" \
      "$(awk -v begin="${begin}" -v end="${end}" 'BEGIN { printf "%.1f", end - begin }')" \
      "${detail}" >> "${work}/result"
  done
}

# RUN
# Bounded proofs start first, then k-induction, then PDR, which is about the order of their run
# times, so that the longest proof does not start last. The report keeps the table's order.
begin="$(date +%s)"
names=()
while IFS='|' read -r name _; do
  if [[ -z "${only}" || " ${only} " == *" ${name} "* ]]; then names+=("${name}"); fi
done <<< "${table}"
while IFS='|' read -r name top parameters design extras prover cover_depth cuts; do
  [[ -z "${only}" || " ${only} " == *" ${name} "* ]] || continue
  while (($(jobs -rp | wc -l) >= parallel)); do wait -n || true; done
  run_proof "${name}" "${top}" "${parameters}" "${design}" "${extras}" "${prover}" \
    "${cover_depth}" "${cuts}" &
done < <(awk -F'|' '{ print ($6 ~ /^bmc/ ? 0 : $6 ~ /^smtbmc/ ? 1 : 2) "|" $0 }' <<< "${table}" |
  sort -s -t'|' -k1,1n | cut -d'|' -f2-)
wait || true

# REPORT
failed=0
[[ ${#names[@]} -gt 0 ]] || { echo "error: no proof matches '${only}'" >&2; exit 1; }
printf '%-14s %-6s %-20s %-10s %8s\n' proof task engine verdict seconds
for name in "${names[@]}"; do
  if [[ "$(wc -l < "${build}/${name}/result" 2> /dev/null || echo 0)" -ne $(($(wc -w <<< "${tasks}") + 1)) ]]; then
    printf '%-14s %-6s %-20s %-10s %8s  %s\n' "${name}" - - FAIL - "a task left no result"
    failed=1
    continue
  fi
  while IFS='|' read -r proof task engine verdict seconds detail; do
    printf '%-14s %-6s %-20s %-10s %8s  %s\n' "${proof}" "${task}" "${engine}" "${verdict}" \
      "${seconds}" "${detail}" | sed 's/ *$//'
    [[ "${verdict}" == PASS ]] || failed=1
  done < "${build}/${name}/result"
done
echo "formal: $(($(date +%s) - begin)) s wall, work in ${build}"
exit "${failed}"
