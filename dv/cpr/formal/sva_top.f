+incdir+../../../rtl
+define+CYB_CHECK_LATENCY
+define+CYB_CHECK_EPOCH
../../../rtl/cyb_cpr_pkg.sv
../../../rtl/cyb_clock_gate.sv
../../../rtl/cyb_reset_sync.sv
../../../rtl/cyb_cpr_metric.sv
../../../rtl/cyb_cpr_estimate.sv
../../../rtl/cyb_cpr_rotate.sv
../../../rtl/cyb_cpr_frame.sv
../../../rtl/cyb_cpr_pilot.sv
../../../rtl/cyb_cpr_queue.sv
../../../rtl/cyb_cpr_delay.sv
../../../rtl/cyb_cpr_ctrl.sv
../../../rtl/cyb_cpr.sv
cyb_cpr_unwrap_check.sv
cyb_cpr_event_check.sv
cyb_cpr_latency_check.sv
cyb_cpr_epoch_check.sv
cyb_cpr_formal_top.sv
tb_cpr_top.sv
