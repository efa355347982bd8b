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
# Every input and output port must have its delays, every endpoint a check,
# every register a clock, and no combinational loop may be left. The command
# lists what it finds in the log and returns 0 then.
set constrained [check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -no_clock -loops]
set channel [open $signoff_file a]
puts $channel "== constraints"
puts $channel [expr {$constrained ? "constraints complete" : "constraints incomplete"}]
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
