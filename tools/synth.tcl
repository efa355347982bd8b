# Synthesis and slow-corner timing of one unit, for gatesyn
#
#   gatesyn tools/synth.tcl top=M out=DIR rtl=DIR files=.. libs=.. dont_use=..
#                           sdc=.. resets=.. params=.. memory_bits=N threads=N
#                           gate_cells=.. clock_gating=on|off
#                           name=N top_file=F blackbox=.. [stages=DIR]
#
# name labels the results where one top is synthesized as several parts;
# top_file replaces rtl/M.sv, and the modules in blackbox stay black boxes.
#
# Values that hold several words are one argument each, with spaces between
# the words. The run fails when the worst setup slack of the layout estimate
# is negative.

set settings [dict create files {} dont_use {} sdc {} resets {} params {} memory_bits {} \
  threads 1 gate_cells {} clock_gating off name {} top_file {} blackbox {} stages {}]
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
if {$name eq {}} {
  set name $top
}
if {$top_file eq {}} {
  set top_file [file join $rtl $top.sv]
}

file mkdir $out

# Slow-corner cells
read_liberty $libs
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# Inferred clock gates. The platform bars the kit's integrated clock gates,
# so the ones we infer from register enables are let back in by name.
if {$clock_gating eq "on"} {
  if {[llength $gate_cells] == 0} {
    error "clock_gating=on needs gate_cells="
  }
  unset_dont_use $gate_cells
  set_clock_gating
} elseif {$clock_gating ne "off"} {
  error "clock_gating=$clock_gating is neither on nor off"
}

# Design at its full-size parameters
set options [list -top $top -include $rtl -library_dir $rtl]
foreach param $params {
  lappend options -parameter $param
}
foreach module $blackbox {
  lappend options -blackbox $module
}
read_rtl {*}$options {*}$files $top_file
if {[llength $resets] > 0} {
  set_reset_inputs $resets
}
if {$memory_bits ne {}} {
  set_memory_limit $memory_bits
}

# Registers keep the polarity of the RTL so that equivalence checks can name
# stored values.
set_design_rules -same_polarity
set_thread_count $threads

foreach constraints $sdc {
  read_sdc $constraints
}

# The inner stages guide eqcheck through a proof of the netlist. With clock
# gating, write_hints adds the job keys that the gates need to hints.lec.
if {$stages ne {}} {
  synthesize -stages $stages
  if {$clock_gating eq "on"} {
    write_hints $stages
  }
} else {
  synthesize
}

# Reports
report_results > [file join $out results.txt]
report_checks -path_delay max -group_path_count 5 > [file join $out timing.txt]
report_estimate > [file join $out estimate.txt]
report_cell_usage > [file join $out cells.txt]
write_netlist [file join $out $top.v]

# Summary line
#
# The verdict is the worst path of report_estimate, which is the slack that
# gatesyn's note FLOW-040 gives by its estimate of the layout (wires, clock
# tree, port buffers). The ideal-clock timing of report_results, with wires
# by fan-out alone, is listed beside it.
proc read_lines {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return [split $text "\n"]
}

set results [dict create]
foreach line [read_lines [file join $out results.txt]] {
  if {[regexp {^(cells|registers|area|worst slack) (\S+)$} $line -> key value]} {
    dict set results $key $value
  }
}
set estimate {}
foreach line [read_lines [file join $out estimate.txt]] {
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> value]} {
    if {$estimate eq {} || $value < $estimate} {
      set estimate $value
    }
  }
}

# Clock gates, inferred or from the wrapper, by the kit's gate cells
set gates 0
foreach line [read_lines [file join $out cells.txt]] {
  if {[regexp {^\s*([0-9]+)\s+[0-9.]+\s+(\S+)$} $line -> count cell]} {
    foreach pattern $gate_cells {
      if {[string match $pattern $cell]} {
        incr gates $count
        break
      }
    }
  }
}

foreach key {cells registers area {worst slack}} {
  if {![dict exists $results $key]} {
    puts stderr "$name: no '$key' line in results.txt"
    exit 1
  }
}

set channel [open [file join $out summary.tsv] w]
puts $channel [join [list $name [dict get $results cells] [dict get $results registers] $gates \
  [dict get $results area] $estimate [dict get $results {worst slack}]] "\t"]
close $channel

if {$estimate eq {}} {
  puts stderr "$name: no timed path in the estimate"
  exit 1
}
if {$estimate < 0} {
  puts stderr "$name: worst setup slack $estimate ps at the slow corner"
  exit 1
}
puts "$name: [dict get $results cells] cells, [dict get $results registers] flip-flops,\
  $gates clock gates, worst setup slack $estimate ps by the layout estimate,\
  [dict get $results {worst slack}] ps with ideal clocks"
