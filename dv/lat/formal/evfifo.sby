[tasks]
control
data

[options]
control: mode prove
control: depth 2
# The record marks are checked to 12 cycles after reset only. Deeper runs,
# and the unbounded claim of the harness (FV_INDUCTION), take longer than the
# five minutes a proof has.
data: mode bmc
data: depth 12

[engines]
control: smtbmc yices
data: abc bmc3

[script]
control: read_slang -DFORMAL -DFV_CONTROL -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
data: read_slang -DFORMAL -Irtl --top fv_evfifo rtl/lat/gz_lat_pkg.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv dv/lat/formal/fv_evfifo.sv
prep -top fv_evfifo
# Mapping the bank RAMs to flops here, before the prover's own flow, keeps
# the harness's reads of single words as plain wires. The RAMs stay whole.
memory_map
opt -full

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/lat/gz_lat_pkg.sv ../../../rtl/lat/gz_lat_pkg.sv
rtl/common/gz_rf_1r1w.sv ../../../rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_64x64.sv ../../../rtl/macros/fakeregfile_64x64.sv
rtl/lat/gz_lat_evfifo.sv ../../../rtl/lat/gz_lat_evfifo.sv
dv/lat/formal/fv_evfifo.sv fv_evfifo.sv
