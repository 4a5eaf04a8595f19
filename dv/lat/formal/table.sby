[tasks]
prove
events
reach

[options]
prove: mode prove
prove: depth 2
events: mode prove
events: depth 2
reach: mode cover
reach: depth 70

[engines]
prove: smtbmc bitwuzla
events: smtbmc bitwuzla
reach: smtbmc yices

[script]
prove: read_slang -DFORMAL -Irtl --top fv_table rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/lat/gz_lat_untracked.sv rtl/lat/gz_lat_table.sv dv/lat/formal/fv_table.sv
reach: read_slang -DFORMAL -Irtl --top fv_table rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/lat/gz_lat_untracked.sv rtl/lat/gz_lat_table.sv dv/lat/formal/fv_table.sv
events: read_slang -DFORMAL -DFV_EVENTS -Irtl --top fv_table rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/lat/gz_lat_untracked.sv rtl/lat/gz_lat_table.sv dv/lat/formal/fv_table.sv
# prove: k-induction over one step, so the proof is unbounded. The harness
# picks two slots from input bits held after the first step, so it covers
# every pair, and asserts the strengthening invariants (hit vectors and
# untracked bits equal a lookup of the table as it is). With Yices the
# induction did not finish in 15 minutes; Bitwuzla closes it.
# events: takes the results of prove as assumptions and proves that
# slot_evt_o names exactly the slots changed, the contract that the scanner
# proof's table model follows.
# reach: reaches a takeover, a slot reused at the edge of its retirement, a
# full table (first at step 67), an untracked duplicate and an untracked
# final response within 70 steps of reset.
# The payload RAMs feed only the response results, which the harness leaves
# open, so they drop out of the proof with their contents.
prep -top fv_table

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/lat/gz_lat_pkg.sv ../../../rtl/lat/gz_lat_pkg.sv
rtl/common/gz_rf_1r1w.sv ../../../rtl/common/gz_rf_1r1w.sv
rtl/lat/gz_lat_untracked.sv ../../../rtl/lat/gz_lat_untracked.sv
rtl/lat/gz_lat_table.sv ../../../rtl/lat/gz_lat_table.sv
dv/lat/formal/fv_table.sv fv_table.sv
