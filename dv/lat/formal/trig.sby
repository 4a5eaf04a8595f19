[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -Irtl --top fv_trig rtl/lat/gz_lat_pkg.sv rtl/common/gz_delay.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/lat/gz_lat_evfifo.sv rtl/lat/gz_lat_trig.sv dv/lat/formal/fv_trig.sv
prep -top fv_trig

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/lat/gz_lat_pkg.sv ../../../rtl/lat/gz_lat_pkg.sv
rtl/common/gz_delay.sv ../../../rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv ../../../rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_64x64.sv ../../../rtl/macros/fakeregfile_64x64.sv
rtl/lat/gz_lat_evfifo.sv ../../../rtl/lat/gz_lat_evfifo.sv
rtl/lat/gz_lat_trig.sv ../../../rtl/lat/gz_lat_trig.sv
dv/lat/formal/fv_trig.sv fv_trig.sv
