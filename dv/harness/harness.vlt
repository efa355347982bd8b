`verilator_config

// The harness Verilates the soft-stage datapath units once each and links
// them into the top, because Verilating the whole top in one pass needs more
// than 9 GB.
hier_block -module "cyb_lrp"
hier_block -module "cyb_select"
