`verilator_config

// The packages hold the constants of the whole design and every module uses
// only some of them, so unused package parameters are expected there.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The datapath reset also holds the pipeline clock gate open, so flops behind
// the gate see the reset even from a random start where it never falls, and
// the assertions' disable conditions read the same resets.
lint_off -rule SYNCASYNCNET -file "*/cyb_sdfec.sv"
