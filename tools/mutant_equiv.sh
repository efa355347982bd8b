#!/usr/bin/env bash
# Proves a mutated unit equal to the RTL: gatesyn synthesizes the mutated
# copy, and eqcheck compares that netlist with a reference of the RTL.
#
#   mutant_equiv.sh UNIT WORK RTL MUTATED_RTL "PARAMS" "FILES" "LIBS"
#
# FILES are the packages and the clock gate, relative to either rtl/. Only
# exit 0 of eqcheck passes.
set -euo pipefail

tools=$(realpath "$(dirname "$0")")
unit=$1
work=$(realpath -m "$2")
rtl=$(realpath "$3")
mutated=$(realpath "$4")
params=$5
files=$6
libs=$7

rm -rf "$work"
mkdir -p "$work/in"
cd "$work"

original_files=()
mutated_files=()
for file in $files; do
  original_files+=("$rtl/$file")
  mutated_files+=("$mutated/$file")
done

# Netlist of the mutated copy
gatesyn "$tools/mutant_synth.tcl" top="$unit" rtl="$mutated" out=in \
  "files=${mutated_files[*]}" "libs=$libs" "params=$params" threads=4 >synth.log 2>&1 \
  || { tail -n 30 synth.log; exit 1; }

# Reference of the unchanged RTL
options=(--top "$unit" -I "$rtl" -y "$rtl" +libext+.sv --findings in/findings.txt -o in/ref.v)
for param in $params; do
  options+=(-G "$param")
done
for lib in $libs; do
  options+=(--lib "$lib")
done
gatesyn ref "${options[@]}" "${original_files[@]}" "$rtl/$unit.sv" >ref.log 2>&1 \
  || { tail -n 30 ref.log; exit 1; }

liberty=$(printf "'%s', " $libs)
cat >job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${liberty%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
report_json: report.json
log_file: eqcheck.log
budget_wall_s: 1800
JOB

status=0
eqcheck --config job.yaml || status=$?
echo "mutant equivalence of $unit: eqcheck exit $status"
exit $status
