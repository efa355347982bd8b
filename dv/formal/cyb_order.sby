[tasks]
ingress
delivery
pass
epoch

[options]
mode prove
multiclock on
ingress: depth 8
delivery: depth 8
pass: depth 4
epoch: depth 4

[engines]
ingress: abc pdr
delivery: smtbmc bitwuzla
pass: smtbmc bitwuzla
epoch: smtbmc bitwuzla

[script]
read_verilog -formal cyb_formal_clock.v
ingress: read_slang -D FORMAL -D SYNTHESIS -D CYB_CHECK_INGRESS -F order.f --top cyb_formal_top
delivery: read_slang -D FORMAL -D SYNTHESIS -D CYB_LEMMAS -D CYB_CHECK_DELIVERY -F order.f --top cyb_formal_top
pass: read_slang -D FORMAL -D SYNTHESIS -D CYB_LEMMAS -D CYB_CHECK_PASS -F order.f --top cyb_formal_top
epoch: read_slang -D FORMAL -D SYNTHESIS -D CYB_LEMMAS -D CYB_CHECK_EPOCH -F order.f --top cyb_formal_top
prep -top cyb_formal_top

[files]
cyb_pkg.sv rtl/cyb_pkg.sv
cyb_assert.svh rtl/cyb_assert.svh
cyb_clock_gate.sv rtl/cyb_clock_gate.sv
cyb_ingress.sv rtl/cyb_ingress.sv
cyb_sched.sv rtl/cyb_sched.sv
cyb_desc_ring.sv rtl/cyb_desc_ring.sv
cyb_egress.sv rtl/cyb_egress.sv
cyb_order_check.sv dv/formal/cyb_order_check.sv
cyb_formal_front.sv dv/formal/cyb_formal_front.sv
cyb_formal_top.sv dv/formal/cyb_formal_top.sv
cyb_formal_clock.v dv/formal/cyb_formal_clock.v

[file order.f]
cyb_pkg.sv
cyb_clock_gate.sv
cyb_ingress.sv
cyb_sched.sv
cyb_desc_ring.sv
cyb_egress.sv
cyb_order_check.sv
cyb_formal_front.sv
cyb_formal_top.sv
