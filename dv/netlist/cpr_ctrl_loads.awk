# Forces that load cyb_cpr_ctrl's counter flops, read from its netlist
#
# Every flop of gen_counter[k].low_q, carry_q or upper_q is set or cleared
# while the wrapper's gen_counter[k].load holds. The forces act on the
# inverted set and clear nets inside the PDK's cell model
# (DFFASRHQN*: int_fwire_r and int_fwire_s), because a force on a pin would
# also force the net that the pin shares with every other flop.

function fail(text) {
  print "cpr_ctrl_loads.awk: " text > "/dev/stderr"
  failed = 1
  exit 1
}

match($0, /^ *[A-Za-z0-9_]+ \\gen_counter\[[0-9]+\]\.(low_q|carry_q|upper_q)(\[[0-9]+\])?\$[^ ]* +\($/) {
  if ($1 !~ /^DFFASRHQNx[0-9]+_ASAP7_75t_R$/) fail("counter flop of unexpected cell " $1)
  instance = "u_netlist." $2 " "
  rest = $2
  sub(/^\\gen_counter\[/, "", rest)
  counter = rest
  sub(/\].*$/, "", counter)
  sub(/^[0-9]+\]\./, "", rest)
  sub(/\$.*$/, "", rest)
  bit = "gen_counter[" counter "]." rest
  load = "gen_counter[" counter "].load"
  printf "    force %s.int_fwire_r = !%s.SETN || (%s && %s);\n", instance, instance, load, bit
  printf "    force %s.int_fwire_s = !%s.RESETN || (%s && !%s);\n", instance, instance, load, bit
  flops++
}

END {
  if (!failed && flops == 0) fail("no counter flop found")
}
