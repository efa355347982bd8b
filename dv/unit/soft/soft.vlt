`verilator_config

// The per-codeword front end is large and repeated 12 times, so the simulator
// builds it as a block of its own, once. The selector's lane and extrinsic
// blocks name themselves through their metacomments. cyb_select_codeword has
// a parameter, and the simulator inlines every instance of such a block
// anyway.
hier_block -module "cyb_lrp_codeword"
