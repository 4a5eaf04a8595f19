[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 10
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -Irtl --top fv_scan rtl/lat/gz_lat_pkg.sv rtl/common/gz_delay.sv rtl/common/gz_rf_1r1w.sv rtl/lat/gz_lat_scan.sv dv/lat/formal/fv_scan.sv
# The cover run shows that timeouts, cancels, withdrawn marks and old marks
# are reached within 16 steps of reset, so these cases lie inside what the
# proof covers.
# k-induction over ten steps, longer than a compare's way from its read to
# tmo_o (eight edges), with the harness's scan order and reported-mark
# invariants, so the proof is unbounded. The table is the harness's model of
# its contract with the scanner.
prep -top fv_scan
# The scanner's payload copy only sets the age, which the properties leave
# open, so its read data are cut and every age is possible.
cutpoint w:u_scan.u_pay.rdata_o
opt_clean

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/lat/gz_lat_pkg.sv ../../../rtl/lat/gz_lat_pkg.sv
rtl/common/gz_delay.sv ../../../rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv ../../../rtl/common/gz_rf_1r1w.sv
rtl/lat/gz_lat_scan.sv ../../../rtl/lat/gz_lat_scan.sv
dv/lat/formal/fv_scan.sv fv_scan.sv
