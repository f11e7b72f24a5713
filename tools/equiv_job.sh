#!/bin/sh
set -eu

run_dir=$1
top=$2
file_list=$3
netlist=$4
stages=$5
platform=$6
budget=$7

# LIBRARIES
# The same slow-corner RVT set as synthesis, macros last
lib_dir=$platform/lib/NLDM
cells="AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz"
libs=""
for cell in $cells; do
  libs="$libs $lib_dir/asap7sc7p5t_$cell"
done
macros="$lib_dir/fakeregfile_128x64.lib $lib_dir/fakeram7_2048x39.lib"

# INPUTS
# The checker refuses links and inputs in its own folder, so real copies go
# one folder below the folder it runs in.
rm -rf "$run_dir"
mkdir -p "$run_dir/in"
cp "$netlist" "$run_dir/in/net.v"
if [ -n "$stages" ]; then
  cp -r "$stages" "$run_dir/in/stages"
fi
ref_libs=""
for lib in $macros; do
  ref_libs="$ref_libs --lib $lib"
done
# shellcheck disable=SC2086
gatesyn ref --top "$top" $ref_libs --hierarchical -o "$run_dir/in/ref.v" \
  --findings "$run_dir/in/findings.txt" -F "$file_list" > "$run_dir/ref.log" 2>&1

# Reads past the end of an array (SV-276) give x in the reference, and
# synthesis may pick any value there. Only then are the reference's x taken as
# don't care. For any other x the netlist must agree whatever value it takes.
golden_x=free
if grep -q "^x Index" "$run_dir/in/findings.txt"; then
  golden_x=dont_care
fi

# JOB
lib_list=""
for lib in $libs $macros; do
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
hints=""
if [ -n "$stages" ]; then
  hints="hints: ['in/stages']"
fi
cat > "$run_dir/job.yaml" << EOF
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
$hints
budget_wall_s: $budget
threads: 1
report_json: 'report.json'
log_file: 'equiv.log'
EOF

# RUN
# The checker's own exit code is passed on, so only 0 is a pass.
start=$(date +%s)
status=0
(cd "$run_dir" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
end=$(date +%s)
verdict=$(grep -m1 -o '"verdict": *"[A-Z_]*"' "$run_dir/report.json" 2>/dev/null || echo "no report")
echo "$top: eqcheck exit $status, $verdict, golden_x $golden_x, $((end - start)) s" | tee "$run_dir/result.txt"
exit $status
