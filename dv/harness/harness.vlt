`verilator_config

// The soft-stage units and their per-codeword slices repeat with the same
// parameters (36 codeword slices, three of each unit), so the harness
// Verilates each of them once as a block of its own and links the copies into
// the top. The BCH lane is one through its own metacomment. Verilating the
// top in one pass needed more than 9 GB at TP_LANES = 4.
hier_block -module "cyb_lrp"
hier_block -module "cyb_lrp_codeword"
hier_block -module "cyb_bch"
hier_block -module "cyb_select"
hier_block -module "cyb_select_codeword"
