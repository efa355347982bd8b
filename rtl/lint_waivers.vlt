`verilator_config

// The packages hold the constants of the whole design and every module uses
// only some of them, so unused package parameters are expected there.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The datapath reset also holds the pipeline clock gate open, so flops behind
// the gate see the reset even from a random start where it never falls, and
// the assertions' disable conditions read the same resets.
lint_off -rule SYNCASYNCNET -file "*/cyb_sdfec.sv"

// The selector, the BCH lane and the LRP finder take rst_ni only as their
// asynchronous reset. The assertions' disable conditions sample it on the
// clock, which the full lint pass counts as a synchronous use. The lane and
// the finder are hierarchical blocks, so that pass reports them apart from
// the top.
lint_off -rule SYNCASYNCNET -file "*/cyb_select.sv" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*/cyb_bch_lane.sv" -match "*'rst_ni'*"
lint_off -rule SYNCASYNCNET -file "*/cyb_lrp.sv" -match "*'rst_ni'*"

// The carrier recovery units take rst_ni only as their asynchronous reset,
// and the assertions' disable conditions sample it on the clock, as above.
lint_off -rule SYNCASYNCNET -file "*/cyb_cpr_*.sv" -match "*'rst_ni'*"
