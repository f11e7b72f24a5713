#!/usr/bin/env bash
# Usage: equiv.sh MODE FOLDER TOP NETLIST STAGES PLATFORM_DIR BUDGET_S FILE_LIST...
#   MODE unit:  a unit's netlist, routed or synthesized alone, reset applied
#   MODE whole: a synthesized build, hierarchy kept
# A file list is taken from the current folder unless its path is absolute.
set -euo pipefail

mode=$1
folder=$2
top=$3
netlist=$4
stages=$5
platform_dir=$6
budget=$7
shift 7
file_lists=("$@")
repo=$(pwd -P)

if [[ $mode != unit && $mode != whole ]]; then
  echo "FAIL equiv $top: unknown mode $mode"
  exit 1
fi
if [[ ! -f $netlist ]]; then
  echo "FAIL equiv $top: missing netlist $netlist"
  exit 1
fi

# INPUTS
# The checker refuses links and inputs in its own folder, so real copies go
# one folder below the folder it runs in.
rm -rf "$folder"
mkdir -p "$folder/in"
folder=$(cd "$folder" && pwd -P)
cp "$netlist" "$folder/in/net.v"
hints=""
if [[ -n $stages && -d $stages ]]; then
  cp -r "$stages" "$folder/in/stages"
  hints="hints: ['in/stages']"
fi

# LIBRARIES
# The same slow-corner RVT set as synthesis, macros last
lib_dir=$platform_dir/lib/NLDM
libraries=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
             SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libraries+=("$lib_dir/asap7sc7p5t_$group")
done
macros=("$lib_dir/fakeregfile_128x64.lib" "$lib_dir/fakeram7_2048x39.lib")

# REFERENCE
# The macros come from their libraries in both modes, where they have no
# function and are compared at their pins. They are not given as black boxes,
# because the checker reads the stages of synthesis without the boxes file,
# finds the macros defined nowhere and then drops every stage as a hint. A
# whole build keeps the hierarchy of the RTL.
ref_options=()
list_options=()
for list in "${file_lists[@]}"; do
  [[ $list == /* ]] || list=$repo/$list
  list_options+=(-F "$list")
done
for lib in "${macros[@]}"; do
  ref_options+=(--lib "$lib")
done
libraries+=("${macros[@]}")
if [[ $mode == whole ]]; then
  ref_options+=(--hierarchical)
fi
gatesyn ref --top "$top" "${ref_options[@]}" --findings "$folder/in/findings.txt" \
  -o "$folder/in/ref.v" "${list_options[@]}" > "$folder/ref.log" 2>&1 \
  || { tail -20 "$folder/ref.log"; echo "FAIL equiv $top: no reference"; exit 1; }

# Where the reference holds x, any value of the netlist is taken there, as
# the reference writer asks. A routed unit takes this for every finding that
# leaves x, a whole build only for reads past the end of an array (SV-276),
# where synthesis may pick any value. For any other x the netlist must agree
# whatever value it takes. EQUIV_MATCH_X=1 keeps every x matched in both
# modes, whatever the findings say.
x_findings='^(x|undriven|full_case|parallel_case) '
if [[ $mode == whole ]]; then
  x_findings='^x Index'
fi
golden_x=free
if [[ ${EQUIV_MATCH_X:-0} != 1 ]] && grep -qE "$x_findings" "$folder/in/findings.txt"; then
  golden_x=dont_care
fi

# JOB
# A routed unit names its reset because layout may encode a state machine
# anew, and without a reset the netlist could start in a state that the RTL
# lacks.
lib_list=""
for lib in "${libraries[@]}"; do
  lib_list+="${lib_list:+, }'$lib'"
done
mode_lines="threads: 1"
if [[ $mode == unit ]]; then
  mode_lines=$'reset: {rst_ni: 0}\nreset_cycles: 1'
fi
cat > "$folder/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
$mode_lines
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'equiv.log'
$hints
EOF

# CHECK
# Only exit 0 with a report that says equivalent is a proof. Exit 2 is no
# answer within the budget.
start=$(date +%s)
status=0
(cd "$folder" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
seconds=$(($(date +%s) - start))
verdict=$(grep -m1 -o '"verdict": *"[A-Z_-]*"' "$folder/report.json" 2>/dev/null || echo "no report")
hint_use=$(grep -m1 -o '"hints": *"[^"]*"' "$folder/report.json" 2>/dev/null || echo "no hints")
if [[ $status -eq 0 && $verdict != *'"EQUIVALENT"' ]]; then
  status=1
fi
if [[ $status -eq 0 ]]; then
  echo "PASS equiv $mode $top: netlist equal to the RTL, $verdict, golden_x $golden_x, $hint_use ($seconds s)" \
    | tee "$folder/result.txt"
else
  tail -5 "$folder/run.log"
  echo "FAIL equiv $mode $top: exit $status, $verdict, golden_x $golden_x, $hint_use ($seconds s)" \
    | tee "$folder/result.txt"
fi
exit $status
