#!/usr/bin/env bash
set -u -o pipefail

build_dir=${1:-build}
shift || true
only=("$@")
make_cmd=${MAKE:-make}
root=$(pwd)
failed_to_fail=0

# MUTANTS
# name|proof|file|original text|replacement
mutants=(
  "egress_credit_per_beat|egress|tgl_egress.sv|assign re_done = handshake \&\& beat_re_end \&\& !beat_closing;|assign re_done = handshake \&\& !beat_closing;"
  "egress_fetch_on_write|egress|tgl_egress.sv|assign fetch = !pack_valid \&\& write_ptr != fetch_ptr|assign fetch = write_ptr != fetch_ptr"
  "ingress_last_every_run|ingress_order|tgl_ingress_re.sv|assign job_last_re = bind_run.last_of_job \&\& (bind_sc|assign job_last_re = (bind_sc"
  "ingress_no_credit_check|ingress_re|tgl_ingress_re.sv|assign credit_ok = credits != '0;|assign credit_ok = 1'b1;"
  "ingress_iter_no_credit_check|ingress_re_iter|tgl_ingress_re.sv|assign credit_ok = credits != '0;|assign credit_ok = 1'b1;"
  "ingress_iter_last_every_run|ingress_order_iter|tgl_ingress_re.sv|assign job_last_re = bind_run.last_of_job \&\& (bind_sc|assign job_last_re = (bind_sc"
  "ingress_store_ignores_overlap|ingress_iter|tgl_ingress_re_rsc.sv|take_ok = check_valid \&\& !overlap_q;|take_ok = check_valid;"
  "ingress_overlap_unwrapped|ingress_iter|tgl_ingress_re_rsc.sv|held_ahead = held.first - job_range.first;|held_ahead = (held.first >= job_range.first) ? held.first - job_range.first : '1;"
  "ctx_release_any_owner|ctx_state|tgl_ctx_state.sv|owner_q\[bank\]\[prb\] == release_slot) begin|1'b1) begin"
  "job_table_free_by_first|job_table|tgl_job_table.sv|assign tail = take_ptr\[OWNER\];|assign tail = take_ptr[0];"
  "order_tlast_first_beat|order|tgl_egress.sv|m_llr_tlast <= hold_end \&\& hold_meta.last_of_job;|m_llr_tlast <= hold_meta.last_of_job;"
)

for mutant in "${mutants[@]}"; do
  IFS='|' read -r name proof file original replacement <<< "$mutant"
  if [ ${#only[@]} -gt 0 ] && [[ ! " ${only[*]} " =~ " $name " ]]; then
    continue
  fi
  work="$build_dir/formal/mutants/$name"
  rm -rf "$work"
  mkdir -p "$work/rtl"
  cp rtl/*.sv "$work/rtl/"

  # Apply the fault, and refuse a pattern that no longer matches the RTL.
  sed -i "s/$original/$replacement/" "$work/rtl/$file"
  if cmp -s "rtl/$file" "$work/rtl/$file"; then
    echo "mutant $name: pattern not found in rtl/$file"
    failed_to_fail=1
    continue
  fi

  $make_cmd --no-print-directory -C "$root" "formal-$proof" BUILD_DIR="$work/build" \
    FORMAL_RTL="$work/rtl" FORMAL_TASKS=prove > "$work/make.log" 2>&1
  # Only a counterexample counts, not a timeout or a tool error.
  status=$(cat "$work/build/formal/$proof/run_prove/status" 2>/dev/null || true)
  if [ "${status%% *}" = FAIL ]; then
    assertion=$(grep -hE "failed assertion" "$work/build/formal/$proof/run_prove/logfile.txt" | head -n 1 |
      sed 's/.*failed assertion //')
    echo "mutant $name: proof $proof failed as expected, $assertion"
  else
    echo "mutant $name: proof $proof ended ${status:-without a result}, not with a counterexample"
    failed_to_fail=1
  fi
done

exit $failed_to_fail
