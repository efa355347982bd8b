#!/usr/bin/env bash
# Proves a mutated unit equal to the RTL with eqcheck
#
#   mutant_equiv.sh UNIT WORK RTL MUTATED_RTL "PARAMS" "FILES" "LIBS"
#
# The mutated copy is the reference and the unchanged RTL is synthesized.
# A fault can leave a net undriven, which the reference holds as x, and
# under golden_x: free the netlist must then agree for every value of it.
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

# Netlist of the unchanged RTL
gatesyn "$tools/mutant_synth.tcl" top="$unit" rtl="$rtl" out=in \
  "files=${original_files[*]}" "libs=$libs" "params=$params" threads=4 >synth.log 2>&1 \
  || { tail -n 30 synth.log; exit 1; }

# Reference of the mutated copy
options=(--top "$unit" -I "$mutated" -y "$mutated" +libext+.sv --findings in/findings.txt -o in/ref.v)
for param in $params; do
  options+=(-G "$param")
done
for lib in $libs; do
  options+=(--lib "$lib")
done
gatesyn ref "${options[@]}" "${mutated_files[@]}" "$mutated/$unit.sv" >ref.log 2>&1 \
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
