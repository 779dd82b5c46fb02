#!/usr/bin/env bash
# Deliberate test bugs in the formal proofs, run from the repository root: each bug is
# one line changed by sed in a copy of the tree under build/planted_bugs/, and one task
# of the proof that should see it runs there. A bug is caught when that task finds a
# counterexample or fails its induction step. The assertions that fail are printed, and
# so is the property named for the bug when it is not among them.
# Usage: dv/formal/planted_bugs.sh [<bug>...], every bug by default. The script exits 0
# when every bug is caught, 1 when one is missed, and 2 when one could not be applied.
set -uo pipefail

copy=build/planted_bugs

# BUGS
# <bug>#<file>#<sed expression>#<text the change adds>#<proof>/<task>#<property>
bug_table=(
  "tag_freed_at_issue#rtl/kfec_queue_sched.sv#s/assign tag_free = writer_retire || writer_done;/assign tag_free = writer_retire || writer_start;/#assign tag_free = writer_retire || writer_start;#queue_sched/bmc#a_end_held"
  "read_burst_uncut#rtl/kfec_dma_burst_issue.sv#s/to_boundary = BURST_W'(BURST_MAX) - BURST_W'(entry_beat_addr_i\[c\]\[3:0\]);/to_boundary = BURST_W'(BURST_MAX);/#to_boundary = BURST_W'(BURST_MAX);#dma_rd/bursts#a_in_page"
  "write_done_entry_0#rtl/kfec_dma_wr.sv#s/done_q\[c\].tag <= entry_q\[c\]\[index\].tag;/done_q[c].tag <= entry_q[c][0].tag;/#done_q[c].tag <= entry_q[c][0].tag;#dma_wr/routes#a_done_route"
  "pi_not_reduced#rtl/kfec_qpp_agen.sv#s/pi_next\[l\]\( *\)= pi_wrapped\[WIDE_W-1\] ? pi_sum : pi_wrapped;/pi_next[l]\1= pi_sum;/#= pi_sum;#qpp_agen/k40#a_range"
  "single_f2_step#rtl/kfec_qpp_agen.sv#s/agen_double_q <= WIDE_W'({f2_i, 1'b0});/agen_double_q <= WIDE_W'(f2_i);/#agen_double_q <= WIDE_W'(f2_i);#qpp_agen/k40#a_permutation"
  "harq_sees_no_write_back#rtl/kfec_rate_recovery.sv#s/\.harq_wr_idle_i\( *\)(wb_pending_q == '0),/.harq_wr_idle_i\1(1'b1),/#(1'b1),#rate_recovery/prove#a_harq_order"
  "decision_without_last_work#rtl/kfec_power_ctrl.sv#s/(work || work_q || qreq_sync)/(work || qreq_sync)/#(work || qreq_sync)#power_ctrl/prove#a_accept_no_job"
  "shift_wrap_off_by_one#rtl/kfec_ldpc_shift.sv#s/assign wrap\( *\)= z_i - amount_i;/assign wrap\1= z_i - amount_i - AMOUNT_W'(z_i < AMOUNT_W'(LANES));/#- AMOUNT_W'(z_i < AMOUNT_W'(LANES));#ldpc_shift/lanes96#a_cyclic_shift"
  "no_stall_on_pending_column#rtl/kfec_ldpc_sched.sv#s/assign issue = entry_valid_q && !entry_pending && advance/assign issue = entry_valid_q \&\& advance/#assign issue = entry_valid_q && advance#ldpc_layer/nb4_c6#a_no_stale_read"
)

selected=()
for entry in "${bug_table[@]}"; do
  name=${entry%%#*}
  [[ $# -gt 0 && " $* " != *" $name "* ]] && continue
  selected+=("$entry")
done
if [[ ${#selected[@]} -eq 0 ]]; then
  echo "no planted bug matches '$*'"
  exit 2
fi

# APPLY
# Every change is tried on its own file first, so that a line that has moved stops the
# run before any proof starts.
rm -rf "$copy"
mkdir -p "$copy/changed"
for entry in "${selected[@]}"; do
  IFS='#' read -r name file expression adds target property <<< "$entry"
  sed -e "$expression" "$file" > "$copy/changed/$name.sv"
  before=$(grep -cF -- "$adds" "$file")
  after=$(grep -cF -- "$adds" "$copy/changed/$name.sv")
  if cmp -s "$file" "$copy/changed/$name.sv" || [[ $after -le $before ]]; then
    echo "$name: the line was not found in $file, so the bug was not applied"
    exit 2
  fi
done

# RUN
caught=()
missed=()
for entry in "${selected[@]}"; do
  IFS='#' read -r name file expression adds target property <<< "$entry"
  tree=$copy/$name
  proof=${target%/*}
  task=${target#*/}
  mkdir -p "$tree"
  cp -r Makefile rtl dv syn "$tree"/
  cp "$copy/changed/$name.sv" "$tree/$file"
  echo "$name: $file"
  diff "$file" "$tree/$file"
  (cd "$tree" && JOBS=1 BUILD_ROOT=build/formal dv/formal/run_formal.sh "$target") \
    > "$copy/$name.txt" 2>&1
  log=$tree/build/formal/${proof}_$task.log
  status=none
  [[ -f $tree/build/formal/${proof}_$task/status ]] \
    && read -r status _ < "$tree/build/formal/${proof}_$task/status"
  failing=$(sed -n 's/.*Assert failed in [^:]*: \([^ ]*\).*/\1/p' "$log" 2>/dev/null \
    | sed 's/.*\.//' | sort -u | tr '\n' ' ')
  failing=${failing% }
  how=""
  [[ $status == FAIL ]] && how="a counterexample from reset"
  [[ $status == UNKNOWN ]] && grep -q 'returned FAIL for induction' "$log" && how="its induction step"
  if [[ -n $how && -n $failing ]]; then
    note=""
    [[ " $failing " != *" $property "* ]] && note=", not on $property"
    echo "$name: caught, $target fails $failing in $how$note"
    caught+=("$name")
  else
    echo "$name: MISSED, $target ends $status, failing: ${failing:-nothing}; see $log"
    missed+=("$name")
  fi
done

echo "caught: ${caught[*]:-none}"
echo "missed: ${missed[*]:-none}"
[[ ${#missed[@]} -eq 0 ]]
