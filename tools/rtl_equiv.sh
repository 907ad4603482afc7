#!/usr/bin/env bash
# Usage: tools/rtl_equiv.sh REVISION TOP OUT_DIR [NAME=VALUE ...]
set -eu -o pipefail

[ $# -ge 3 ] || { echo "usage: $0 REVISION TOP OUT_DIR [NAME=VALUE ...]"; exit 1; }
revision=$1
top=$2
out=$3
shift 3
params=()
for param in "$@"; do params+=(-G "$param"); done
root=$(pwd)
libs=(
  "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
lib_flags=()
for lib in "${libs[@]}"; do lib_flags+=(--lib "$lib"); done
lib_list=$(printf "'%s', " "${libs[@]}")

# SOURCES
rm -rf "$out"
mkdir -p "$out/then" "$out/now"
git archive "$revision" rtl | tar -x -C "$out/then"
sed "s|^rtl/|$out/then/rtl/|" "$out/then/rtl/tgl_rtl.f" > "$out/then.f"
sed "s|^rtl/|$root/rtl/|" rtl/tgl_rtl.f > "$out/now.f"
common=(--top "$top" "${params[@]}" --blackbox tgl_ram_sp --boxes-by-parameters)

# REFERENCES AND NETLIST
gatesyn ref "${common[@]}" -f "$out/then.f" -o "$out/then/ref.v" --findings "$out/then/findings.txt" \
  > "$out/then/ref.log" 2>&1
gatesyn ref "${common[@]}" -f "$out/now.f" -o "$out/now/ref.v" --findings "$out/now/findings.txt" \
  > "$out/now/ref.log" 2>&1
mkdir -p "$out/net"
gatesyn "${common[@]}" "${lib_flags[@]}" --same-polarity --threads 2 --stages "$out/stages" \
  -o "$out/net/$top.v" -f "$out/now.f" > "$out/synth.log" 2>&1

# PROOFS
# An x in either reference must hold for every value it can take, so the proofs run with golden_x free.
status=0
for side in then now; do
  cat > "$out/job_$side.yaml" <<EOF
input_paths:
  - ['$side/ref.v', '$side/ref.v.boxes']
  - ['net/$top.v', '$side/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['stages']
threads: 2
budget_wall_s: ${EQUIV_BUDGET_S:-1800}
report_json: report_$side.json
EOF
  if (cd "$out" && eqcheck --config "job_$side.yaml" > "eq_$side.log" 2>&1); then
    echo "$top at $revision against the working tree ($side reference): equivalent"
  else
    echo "$top at $revision against the working tree ($side reference): not proved, see $out/eq_$side.log"
    status=1
  fi
done
exit $status
