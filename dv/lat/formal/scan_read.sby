[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 72

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -Irtl --top fv_scan_read rtl/lat/gz_lat_pkg.sv rtl/common/gz_delay.sv rtl/common/gz_rf_1r1w.sv rtl/lat/gz_lat_untracked.sv rtl/lat/gz_lat_table.sv rtl/lat/gz_lat_scan.sv dv/lat/formal/fv_scan_read.sv
# The register file is listed below for the simulator run only, and the proof
# starts at the scanner's command port. The table drops out of the proof, because the
# read's timing does not depend on it.
# The cover run reaches a done, a done with changed set, and a done after
# the longest wait (Slots + 2 cycles, within the bound).
# k-induction over one step: the harness bounds the wait at every step by the
# distance from the scan index to the read's slot, so the proof is unbounded.
prep -top fv_scan_read
# The scanner's payload copy only fills the read's result fields, which the
# properties leave open, so its read data are cut.
cutpoint w:u_scan.u_pay.rdata_o
opt_clean

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/lat/gz_lat_pkg.sv ../../../rtl/lat/gz_lat_pkg.sv
rtl/common/gz_delay.sv ../../../rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv ../../../rtl/common/gz_rf_1r1w.sv
rtl/lat/gz_lat_untracked.sv ../../../rtl/lat/gz_lat_untracked.sv
rtl/lat/gz_lat_table.sv ../../../rtl/lat/gz_lat_table.sv
rtl/lat/gz_lat_regs_cfg.sv ../../../rtl/lat/gz_lat_regs_cfg.sv
rtl/lat/gz_lat_regs_stat.sv ../../../rtl/lat/gz_lat_regs_stat.sv
rtl/lat/gz_lat_regs.sv ../../../rtl/lat/gz_lat_regs.sv
rtl/lat/gz_lat_scan.sv ../../../rtl/lat/gz_lat_scan.sv
dv/lat/formal/fv_scan_read.sv fv_scan_read.sv
