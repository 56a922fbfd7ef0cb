#!/bin/sh
# Equivalence of a mutated RTL copy with the RTL, from reset, by eqcheck.
# usage: eqcheck_mutant.sh TOP OUT_DIR GOLDEN_LIST MUTANT_LIST BUDGET_S [NAME=VALUE ...] -- LIBERTY_FILES...
#
# Both file lists are read by gatesyn's reference writer (Yosys word cells,
# nothing optimised). The mutant's reference is lowered to Yosys gate cells
# by yosys techmap, since eqcheck takes a netlist of cells as its candidate,
# and compared with the golden reference in mode reset: both designs start
# from one clock tick with rst high, registers are free (not paired by name),
# and every output has to agree on every input sequence after that.
# The macros are liberty cells, compared at their pins.
# Exit: eqcheck's own (0 equivalent, 1 not equivalent, 2 no answer, more: refused).
set -e
top=$1
out=$2
golden=$3
mutant=$4
budget=$5
shift 5

params=""
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  params="$params -G $1"
  shift
done
[ "$1" = "--" ] && shift

lib_options=""
lib_list=""
lib_reads=""
for lib in "$@"; do
  lib=$(realpath "$lib")
  lib_options="$lib_options --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
  lib_reads="$lib_reads read_liberty -lib $lib;"
done

# eqcheck refuses inputs in its own folder and paths through links
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")

gatesyn ref --top "$top" $params $lib_options -o "$out/in/gold.v" \
  --findings "$out/in/gold_findings.txt" -f "$golden" > "$out/ref_gold.log" 2>&1 || {
  tail -n 20 "$out/ref_gold.log" >&2; exit 5; }
gatesyn ref --top "$top" $params $lib_options -o "$out/in/mutant.v" \
  --findings "$out/in/mutant_findings.txt" -f "$mutant" > "$out/ref_mutant.log" 2>&1 || {
  tail -n 20 "$out/ref_mutant.log" >&2; exit 5; }

# the x constants that the reference writer leaves become 0 in the candidate;
# golden_x: free still makes the golden's x take every value
TMPDIR=/tmp yosys -q -l "$out/lower.log" -p "$lib_reads read_verilog -icells $out/in/mutant.v; \
  hierarchy -top $top; techmap; opt_clean -purge; setundef -zero; \
  write_verilog -noexpr -noattr $out/in/mutant_gates.v" > /dev/null 2>&1 || {
  tail -n 20 "$out/lower.log" >&2; exit 5; }

cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/gold.v', 'in/gold.v.boxes']
  - ['in/mutant_gates.v', 'in/gold.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: reset
reset: {rst: 1}
reset_cycles: 1
golden_x: free
coarse_cells: true
fine_cells: both
clock: ['clk']
threads: 2
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
trace_vcd: difference.vcd
JOB

cd "$out"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep "Verdict:" run.log || echo "eqcheck_mutant: $top: no verdict line, see $out/run.log"
exit $status
