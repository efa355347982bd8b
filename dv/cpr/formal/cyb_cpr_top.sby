[tasks]
latency
epoch

[options]
mode prove
multiclock on
depth 4

[engines]
smtbmc bitwuzla

[script]
read_verilog -formal cyb_formal_clock.v
latency: read_slang -D FORMAL -D SYNTHESIS -D CYB_LEMMAS -D CYB_CHECK_LATENCY --blackboxed-module cyb_cpr_ctrl --blackboxed-module cyb_cpr_frame --blackboxed-module cyb_cpr_metric --blackboxed-module cyb_cpr_estimate --blackboxed-module cyb_cpr_pilot --blackboxed-module cyb_cpr_queue -F top.f --top cyb_cpr_formal_top
epoch: read_slang -D FORMAL -D SYNTHESIS -D CYB_LEMMAS -D CYB_CHECK_EPOCH --blackboxed-module cyb_cpr_ctrl --blackboxed-module cyb_cpr_metric --blackboxed-module cyb_cpr_estimate -F top.f --top cyb_cpr_formal_top
prep -top cyb_cpr_formal_top
memory_map
opt_clean
cutpoint -blackbox

[files]
dv/formal/cyb_formal_clock.v
rtl/cyb_assert.svh
rtl/cyb_cpr_pkg.sv
rtl/cyb_clock_gate.sv
rtl/cyb_reset_sync.sv
rtl/cyb_cpr_metric.sv
rtl/cyb_cpr_estimate.sv
rtl/cyb_cpr_rotate.sv
rtl/cyb_cpr_frame.sv
rtl/cyb_cpr_pilot.sv
rtl/cyb_cpr_queue.sv
rtl/cyb_cpr_delay.sv
rtl/cyb_cpr_ctrl.sv
rtl/cyb_cpr.sv
dv/cpr/formal/cyb_cpr_latency_check.sv
dv/cpr/formal/cyb_cpr_epoch_check.sv
dv/cpr/formal/cyb_cpr_formal_top.sv

[file top.f]
cyb_cpr_pkg.sv
cyb_clock_gate.sv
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
cyb_cpr_latency_check.sv
cyb_cpr_epoch_check.sv
cyb_cpr_formal_top.sv
