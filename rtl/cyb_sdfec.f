// Cayambe-SDFEC, simulation view
+incdir+.
cyb_pkg.sv
cyb_pattern_pkg.sv
cyb_window_pkg.sv
cyb_clock_gate.sv
cyb_reset_sync.sv
cyb_synd432.sv
cyb_locator_rom.sv
cyb_bch_lane.sv
cyb_bch.sv
cyb_lrp_sort.sv
cyb_lrp_codeword.sv
cyb_lrp.sv
cyb_select_lane.sv
cyb_select_extrinsic.sv
cyb_select_codeword.sv
cyb_select.sv
cyb_soft_stage.sv
cyb_hiho.sv
cyb_window_owner.sv
cyb_window_store.sv
cyb_window_copy.sv
cyb_window_hold.sv
cyb_window_entry.sv
cyb_window_soft.sv
cyb_window_hard.sv
cyb_window_last.sv
cyb_sched.sv
cyb_desc_ring.sv
cyb_ingress.sv
cyb_egress.sv
cyb_ctrl.sv
cyb_sdfec.sv
