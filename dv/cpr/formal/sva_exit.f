+incdir+../../../rtl
../../../rtl/cyb_cpr_pkg.sv
../../../rtl/cyb_cpr_queue.sv
../../../rtl/cyb_cpr_delay.sv
cyb_cpr_event_check.sv
tb_cpr_exit.sv
