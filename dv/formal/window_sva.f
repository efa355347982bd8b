+incdir+../../rtl
../../rtl/cyb_pkg.sv
../../rtl/cyb_window_pkg.sv
../../rtl/cyb_sched.sv
../../rtl/cyb_window_owner.sv
../../rtl/cyb_window_store.sv
../../rtl/cyb_window_hard.sv
../../rtl/cyb_window_copy.sv
../../rtl/cyb_window_hold.sv
../../rtl/cyb_window_soft.sv
../../rtl/cyb_window_entry.sv
../../rtl/cyb_window_last.sv
cyb_tile_writes_check.sv
cyb_window_banks_check.sv
cyb_formal_plane.sv
cyb_formal_slice.sv
tb_window.sv
