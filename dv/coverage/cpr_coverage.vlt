`verilator_config

// The package scope of cyb_cpr_pkg is kept in every carrier recovery build
// for the same reason as that of cyb_pkg in coverage.vlt, so that the hits
// of its arithmetic functions reach the data.
public -module "cyb_cpr_pkg" -var "LANES"
