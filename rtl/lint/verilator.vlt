`verilator_config

// The shared packages hold constants for every unit, the register map and the
// testbenches, so any one top leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/gz_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/gz_hash_pkg.sv"
