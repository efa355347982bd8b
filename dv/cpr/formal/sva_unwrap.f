+incdir+../../../rtl
../../../rtl/cyb_cpr_pkg.sv
../../../rtl/cyb_cpr_estimate.sv
cyb_cpr_unwrap_check.sv
tb_cpr_unwrap.sv
