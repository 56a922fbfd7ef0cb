#!/bin/sh
# equivalence of a unit's routed netlist with its RTL, by eqcheck
# usage: eqcheck_unit.sh TOP NETLIST STAGES_DIR OUT_DIR FILE_LIST LIBERTY_FILES...
# EQ_THREADS sets the search threads (2 unless given)
set -e
top=$1
netlist=$2
stages=$3
out=$4
file_list=$5
shift 5

# eqcheck refuses inputs in its own folder and paths through links
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

lib_options=""
lib_list=""
for lib in "$@"; do
  lib_options="$lib_options --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$(realpath "$lib")'"
done
gatesyn ref --top "$top" $lib_options -o "$out/in/ref.v" \
  --findings "$out/in/findings.txt" -f "$file_list"

cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${EQ_THREADS:-2}
budget_wall_s: 3600
report_json: report.json
log_file: eqcheck.log
JOB

cd "$out"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep "Verdict:" run.log || true
if [ "$status" -ne 0 ]; then
  echo "eqcheck_unit: $top: eqcheck exit $status (only 0 passes), see $out/run.log" >&2
  exit 1
fi
