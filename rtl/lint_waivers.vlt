`verilator_config

// The packages hold the constants of the whole design and every module uses
// only some of them, so unused package parameters are expected there.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
