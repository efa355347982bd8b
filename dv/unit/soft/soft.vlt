`verilator_config

// The per-codeword front end and selector are large and repeated 12 times,
// so the simulator builds each as a block of its own, once.
hier_block -module "cyb_lrp_codeword"
hier_block -module "cyb_select_codeword"
