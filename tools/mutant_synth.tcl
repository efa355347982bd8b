# Synthesis of a unit for the proof that a mutant of it is equivalent, for gatesyn
#
#   gatesyn tools/mutant_synth.tcl top=M rtl=DIR out=DIR files=.. libs=.. params=..
#
# Timing plays no part, so there are no constraints. The inner stages guide
# eqcheck.

set settings [dict create files {} params {} threads 1]
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "argument '$word' is not key=value"
  }
  dict set settings $key $value
}
foreach key {top out rtl libs} {
  if {![dict exists $settings $key]} {
    error "missing argument $key="
  }
}
dict for {key value} $settings {
  set $key $value
}
file mkdir $out

read_liberty $libs
set options [list -top $top -include $rtl -library_dir $rtl]
foreach param $params {
  lappend options -parameter $param
}
read_rtl {*}$options {*}$files [file join $rtl $top.sv]
set_design_rules -same_polarity
set_thread_count $threads
synthesize -stages [file join $out stages]
write_netlist [file join $out net.v]
