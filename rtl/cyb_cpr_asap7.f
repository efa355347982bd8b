// Carrier phase recovery, synthesis view with the ASAP7 clock gate
+incdir+.
cyb_cpr_pkg.sv
asap7/cyb_clock_gate.sv
cyb_reset_sync.sv
cyb_cpr_metric.sv
cyb_cpr_estimate.sv
cyb_cpr_rotate.sv
cyb_cpr_frame.sv
cyb_cpr_pilot.sv
cyb_cpr_queue.sv
cyb_cpr_delay.sv
cyb_cpr_ctrl.sv
cyb_cpr.sv
