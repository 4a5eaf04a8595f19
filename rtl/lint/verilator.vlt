`verilator_config

// The shared packages hold constants for every unit, the register map and the
// testbenches, so any one top leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/gz_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/gz_hash_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lat/gz_lat_pkg.sv"
// Assertions are disabled by rst_ni, which counts as a synchronous use of the
// asynchronous reset; no logic uses it that way.
lint_off -rule SYNCASYNCNET
// The statistics struct of gz_lat names a field compl, after the COMPL
// register. It is a C++ keyword, which Verilator renames in its model.
lint_off -rule SYMRSVDWORD -file "*rtl/lat/gz_lat_pkg.sv"
