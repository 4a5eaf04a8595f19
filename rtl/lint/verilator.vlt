`verilator_config

// The shared packages hold constants for every unit, the register map and the
// testbenches, so any one top leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/gz_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/gz_hash_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lat/gz_lat_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/funnel/gz_funnel_pkg.sv"
// Assertions are disabled by rst_ni, which counts as a synchronous use of the
// asynchronous reset; no logic uses it that way.
lint_off -rule SYNCASYNCNET
// COMPL is the register name of the specification. The field shares its
// spelling with a C++ operator keyword, which Verilator renames internally.
lint_off -rule SYMRSVDWORD -file "*rtl/lat/gz_lat_pkg.sv" -match "*'compl'*"
