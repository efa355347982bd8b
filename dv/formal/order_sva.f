+incdir+../../rtl
../../rtl/cyb_pkg.sv
../../rtl/cyb_clock_gate.sv
../../rtl/cyb_ingress.sv
../../rtl/cyb_sched.sv
../../rtl/cyb_desc_ring.sv
../../rtl/cyb_egress.sv
cyb_order_check.sv
cyb_formal_front.sv
tb_order.sv
