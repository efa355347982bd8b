[tasks]
unwrap
queue
exit

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
unwrap: read_slang -D FORMAL -D SYNTHESIS -D CYB_LEMMAS -F unwrap.f --top cyb_cpr_formal_unwrap
queue: read_slang -D FORMAL -D SYNTHESIS -D CYB_LEMMAS -D CYB_CHECK_QUEUE -F exit.f --top cyb_cpr_formal_queue
exit: read_slang -D FORMAL -D SYNTHESIS -D CYB_LEMMAS -D CYB_CHECK_QUEUE -D CYB_CHECK_EXIT -F exit.f --top cyb_cpr_formal_exit
prep
memory_map
opt_clean
unwrap: cutpoint w:u_estimate.phase_q

[files]
rtl/cyb_assert.svh
rtl/cyb_cpr_pkg.sv
rtl/cyb_cpr_estimate.sv
rtl/cyb_cpr_queue.sv
rtl/cyb_cpr_delay.sv
dv/cpr/formal/cyb_cpr_unwrap_check.sv
dv/cpr/formal/cyb_cpr_event_check.sv
dv/cpr/formal/cyb_cpr_formal_unwrap.sv
dv/cpr/formal/cyb_cpr_formal_queue.sv
dv/cpr/formal/cyb_cpr_formal_exit.sv

[file unwrap.f]
cyb_cpr_pkg.sv
cyb_cpr_estimate.sv
cyb_cpr_unwrap_check.sv
cyb_cpr_formal_unwrap.sv

[file exit.f]
cyb_cpr_pkg.sv
cyb_cpr_queue.sv
cyb_cpr_delay.sv
cyb_cpr_event_check.sv
cyb_cpr_formal_queue.sv
cyb_cpr_formal_exit.sv
