#!/usr/bin/env bash
# Usage: equiv.sh BUILD UNIT NETLIST STAGES FOLDER PLATFORM_DIR [BUDGET_S]
set -euo pipefail

build=$1
unit=$2
netlist=$3
stages=$4
folder=$5
platform_dir=$6
budget=${7:-1800}
repo=$(pwd -P)

if [[ ! -f $netlist ]]; then
  echo "FAIL equiv $build $unit: missing netlist $netlist"
  exit 1
fi

rm -rf "$folder"
mkdir -p "$folder/in"
folder=$(cd "$folder" && pwd -P)

# REFERENCE
# The macros stay boxes and are compared at their pins.
gatesyn ref --top "$unit" \
  --blackbox fakeregfile_128x64 --blackbox fakeram7_2048x39 \
  --findings "$folder/in/findings.txt" -o "$folder/in/ref.v" \
  -F "$repo/rtl/ond_$build.f" -F "$repo/rtl/ond_macros.f" > "$folder/ref.log" 2>&1 \
  || { tail -20 "$folder/ref.log"; echo "FAIL equiv $build $unit: no reference"; exit 1; }
cp "$netlist" "$folder/in/net.v"

# Stages of synthesis guide the search where the unit was synthesized with them
hints=""
if [[ -d $stages ]]; then
  cp -r "$stages" "$folder/in/stages"
  hints="hints: ['in/stages']"
fi

# JOB
# Where the reference holds x (an index past the end of an array, say), any
# value of the netlist is taken there, as the reference writer asks.
# EQUIV_MATCH_X=1 keeps every x matched whatever the findings say.
golden_x=free
if [[ ${EQUIV_MATCH_X:-0} != 1 ]] \
  && grep -qE '^(x|undriven|full_case|parallel_case) ' "$folder/in/findings.txt"; then
  golden_x=dont_care
fi

# The reset is named because synthesis may encode a state machine anew, and
# without a reset the netlist could start in a state that the RTL lacks.
lib_dir=$platform_dir/lib/NLDM
libraries=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libraries+="${libraries:+, }'$lib_dir/asap7sc7p5t_$group'"
done
cat > "$folder/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libraries]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
reset: {rst_ni: 0}
reset_cycles: 1
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'equiv.log'
$hints
EOF

# CHECK
# Only exit 0 is a proof. Exit 2 is no answer within the budget.
start=$(date +%s)
status=0
(cd "$folder" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
seconds=$(($(date +%s) - start))
if [[ $status -eq 0 ]]; then
  echo "PASS equiv $build $unit: routed netlist equal to the RTL, golden_x $golden_x ($seconds s)"
else
  tail -5 "$folder/run.log"
  echo "FAIL equiv $build $unit: exit $status after $seconds s"
fi
exit $status
