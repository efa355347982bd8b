`verilator_config

// The 14 sub-block metric instances are Verilated once as a block of their
// own and linked into the top.
hier_block -module "cyb_cpr_metric"

// The datapath reset also holds the tick clock gate open, so flops behind
// the gate see the reset even from a random start where it never falls, and
// the assertions' disable conditions read the same resets.
lint_off -rule SYNCASYNCNET -file "*/cyb_cpr.sv"
