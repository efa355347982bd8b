`verilator_config

// The LRP front end and its codeword slice are Verilated once each as blocks
// of their own and linked into the top. The BCH lane and the selector's lane
// and extrinsic blocks do the same through their own metacomments. We list no
// module with parameters (cyb_bch, cyb_select, cyb_select_codeword): the
// simulator builds such a block apart and then inlines every instance anyway,
// so listing one only adds build time.
hier_block -module "cyb_lrp"
hier_block -module "cyb_lrp_codeword"
