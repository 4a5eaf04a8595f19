[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 70

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -Irtl --top fv_table rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/lat/gz_lat_untracked.sv rtl/lat/gz_lat_table.sv dv/lat/formal/fv_table.sv
# The cover run reaches a takeover, a slot reused at the edge of its
# retirement, a full table (first at step 67), an untracked duplicate and an
# untracked final response within 70 steps of reset, so these cases lie
# inside what the proof covers.
# k-induction over one step: the harness asserts the strengthening invariants
# (hit vectors and untracked bits equal a lookup of the table as it is), so
# the proof is unbounded. The payload RAMs feed only the response results,
# which the harness leaves open, so they drop out of the proof with their
# contents.
prep -top fv_table

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/lat/gz_lat_pkg.sv ../../../rtl/lat/gz_lat_pkg.sv
rtl/common/gz_rf_1r1w.sv ../../../rtl/common/gz_rf_1r1w.sv
rtl/lat/gz_lat_untracked.sv ../../../rtl/lat/gz_lat_untracked.sv
rtl/lat/gz_lat_table.sv ../../../rtl/lat/gz_lat_table.sv
dv/lat/formal/fv_table.sv fv_table.sv
