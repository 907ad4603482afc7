#!/usr/bin/env bash
# Usage: tools/rtl_pair_equiv.sh GOLD_RTL GATE_RTL TOP OUT_DIR [NAME=VALUE ...]
set -eu -o pipefail

[ $# -ge 4 ] || { echo "usage: $0 GOLD_RTL GATE_RTL TOP OUT_DIR [NAME=VALUE ...]"; exit 1; }
gold=$(cd "$1" && pwd)
gate=$(cd "$2" && pwd)
top=$3
out=$4
shift 4
params=()
for param in "$@"; do params+=(-G "$param"); done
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
# Both file lists are pointed at their own folder, whichever root they name.
rm -rf "$out"
mkdir -p "$out/gold" "$out/gate" "$out/net"
sed -E "s|^(.*/)?rtl/|$gold/|" "$gold/tgl_rtl.f" > "$out/gold.f"
sed -E "s|^(.*/)?rtl/|$gate/|" "$gate/tgl_rtl.f" > "$out/gate.f"
common=(--top "$top" "${params[@]}" --blackbox tgl_ram_sp --boxes-by-parameters)

# REFERENCES AND NETLIST
for side in gold gate; do
  gatesyn ref "${common[@]}" -f "$out/$side.f" -o "$out/$side/ref.v" --findings "$out/$side/findings.txt" \
    > "$out/$side/ref.log" 2>&1
done
gatesyn "${common[@]}" "${lib_flags[@]}" --same-polarity --threads 2 --stages "$out/stages" \
  -o "$out/net/$top.v" -f "$out/gate.f" > "$out/synth.log" 2>&1

# PROOFS
# The gate copy is synthesized and proved against the gold reference and its own.
status=0
for side in gold gate; do
  cat > "$out/job_$side.yaml" <<JOB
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
JOB
  if (cd "$out" && eqcheck --config "job_$side.yaml" > "eq_$side.log" 2>&1); then
    echo "$top, gate copy against the $side reference: equivalent"
  else
    echo "$top, gate copy against the $side reference: not proved, see $out/eq_$side.log"
    status=1
  fi
done
exit $status
