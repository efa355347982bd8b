#!/usr/bin/env bash
# Proves the routed netlist of one unit equal to its RTL with eqcheck
#
#   pnr_equiv.sh UNIT WORK RTL "PARAMS" "FILES" "LIBS" TOP_FILE SECONDS THREADS
#
# Only exit 0 of eqcheck passes. eqcheck refuses inputs in its own folder,
# so they lie in in/ below it.
set -euo pipefail

unit=$1
work=$2
rtl=$3
params=$4
files=$5
libs=$6
top_file=$7
seconds=$8
threads=$9

folder=$(realpath -m "$work/equiv")
rm -rf "$folder"
mkdir -p "$folder/in"
cd "$folder"

netlist=$work/layout/results/asap7/$unit/base/6_final.v
stages=$work/synth/stages
for input in "$netlist" "$stages"; do
  if [[ ! -e $input ]]; then
    echo "equiv: missing $input"
    exit 1
  fi
done
cp "$netlist" in/net.v
cp -r "$stages" in/stages

# Reference from the RTL at the layout size
options=(--top "$unit" -I "$rtl" -y "$rtl" +libext+.sv --findings in/findings.txt -o in/ref.v)
for param in $params; do
  options+=(-G "$param")
done
for lib in $libs; do
  options+=(--lib "$lib")
done
gatesyn ref "${options[@]}" $files "$top_file"

# Clocks of the unit. With the tick clock beside clk_i the pulse rule is off,
# so glitches and crossings between the two go unchecked.
clocks="'clk_i'"
extra=""
if grep -qw clk_tick_i in/net.v; then
  clocks="'clk_i', 'clk_tick_i'"
  extra="control_rule: off"
fi

# Where the RTL gives x at an output (a read past the end of an array, as
# in the window bank with one buffer), the netlist may put any value there,
# so such an x lets any value pass. Elsewhere the netlist has to agree with
# every value of an x.
golden_x=free
while read -r kind name rest; do
  if [[ $kind == x && -z $rest ]] && grep -Eq "^\s*output\b.*\b${name};" in/ref.v; then
    golden_x=dont_care
  fi
done <in/findings.txt

# Keys that the synthesis hints ask for, such as clock_gates: as_enables
# where clock gates stand for register enables
needed=$(sed -n 's/^# the job needs //p' in/stages/hints.lec)

liberty=$(printf "'%s', " $libs)
cat >job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${liberty%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clocks]
hints: ['in/stages']
report_json: report.json
log_file: eqcheck.log
budget_wall_s: $seconds
threads: $threads
$extra
$needed
JOB

status=0
eqcheck --config job.yaml || status=$?
echo "equiv: eqcheck exit $status"
exit $status
