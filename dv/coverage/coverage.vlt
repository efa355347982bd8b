`verilator_config

// The simulator lists the points of a package function only through the
// package's own scope, and it drops that scope from every model that reads
// no package table at run time (the lane test, and the BCH lane and LRP
// codeword blocks of the top). The GF(2^9) functions, which run only in those
// models, then count into points that no data file holds. A public parameter
// keeps the scope of cyb_pkg in every model.
public -module "cyb_pkg" -var "GF_M"
