# Sign-off report of a finished layout, run at the end of the final report
#
# Each corner is timed on its own, setup and hold, with the extracted
# parasitics that the final report has read. A section lists the worst slack
# of each path group and then every endpoint that fails.
set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set signoff [open $signoff_file w]
close $signoff

proc signoff_section {file title} {
  set channel [open $file a]
  puts $channel "== $title"
  close $channel
}

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    signoff_section $signoff_file "$corner $check worst"
    report_checks -corner $corner -path_delay $delay -format slack_only >> $signoff_file
    signoff_section $signoff_file "$corner $check failing"
    report_checks -corner $corner -path_delay $delay -format end -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1 >> $signoff_file
  }
}

# Constraints
#
# Every endpoint must have a check, every register a clock, and no
# combinational loop may be left. check_setup lists what it finds in the log
# and returns 0 then. It also finds a port with no delay at all, but not one
# that lacks only its minimum or only its maximum delay.
set setup_clean [check_setup -verbose -no_input_delay -no_output_delay \
  -unconstrained_endpoints -no_clock -loops]

# Port delays
#
# Each data input needs a minimum and a maximum input delay, and each output
# a minimum and a maximum output delay, for rising and for falling data. The
# timer writes the delays it holds as SDC, and a separate interpreter reads
# that file back with the two delay commands replaced by a recorder. A
# command without -min or -max sets both, one without -rise or -fall sets
# both. A delay without -clock is never timed, so it is not counted. Every
# other command of the file is read and ignored.
proc port_delay_gaps {sdc_file} {
  set channel [open $sdc_file r]
  set text [read $channel]
  close $channel
  set reader [interp create -safe]
  $reader eval {
    proc unknown {args} {}
    proc get_ports {args} { return [lindex $args end] }
    proc get_pins {args} { return {} }
    proc get_clocks {args} { return {} }
    proc port_delay {kind args} {
      set levels {}
      set edges {}
      set clocked 0
      foreach word [lrange $args 0 end-1] {
        switch -- $word {
          -min - -max { lappend levels [string range $word 1 end] }
          -rise - -fall { lappend edges [string range $word 1 end] }
          -clock { set clocked 1 }
        }
      }
      if {!$clocked} { return }
      if {$levels eq {}} { set levels {min max} }
      if {$edges eq {}} { set edges {rise fall} }
      foreach port [lindex $args end] {
        foreach level $levels {
          foreach edge $edges {
            set ::held($kind,$port,$level,$edge) 1
          }
        }
      }
    }
    proc set_input_delay {args} { port_delay input {*}$args }
    proc set_output_delay {args} { port_delay output {*}$args }
  }
  $reader eval $text
  set gaps {}
  foreach {kind ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
    foreach port $ports {
      set name [get_full_name $port]
      foreach level {min max} {
        foreach edge {rise fall} {
          if {![$reader eval [list info exists ::held($kind,$name,$level,$edge)]]} {
            lappend gaps "port $name: no $level $kind delay for $edge"
          }
        }
      }
    }
  }
  interp delete $reader
  return $gaps
}

set delays_file [file join $::env(RESULTS_DIR) 6_signoff_delays.sdc]
write_sdc -no_timestamp $delays_file
set gaps [port_delay_gaps $delays_file]

set channel [open $signoff_file a]
puts $channel "== constraints"
puts $channel [expr {$setup_clean ? "check_setup clean" : "check_setup findings"}]
puts $channel "port delays missing [llength $gaps]"
foreach gap [lrange $gaps 0 19] {
  puts $channel $gap
}
set complete [expr {$setup_clean && [llength $gaps] == 0}]
puts $channel [expr {$complete ? "constraints complete" : "constraints incomplete"}]
close $channel

# Routing and cells
#
# A signal net with two or more pins and no wire is unrouted. Cells count
# every instance but fill and tap cells.
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  incr signal_nets
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
set cells 0
foreach instance [$block getInsts] {
  if {[[$instance getMaster] getType] eq "CORE"} {
    incr cells
  }
}

set channel [open $signoff_file a]
puts $channel "== nets"
puts $channel "signal nets $signal_nets"
puts $channel "unrouted nets $unrouted_nets"
puts $channel "== cells"
puts $channel "cells $cells"
puts $channel "== end"
close $channel
