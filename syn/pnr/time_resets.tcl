# Reset timing from placement on
#
# Placement has buffered the reset tree by now. We take back the false path
# of the SDC, so clock tree, repair, routing and the final reports time the
# reset port to every clear and preset pin (recovery and removal) as a data
# path from the synchronizer flop that drives it at the top.
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
