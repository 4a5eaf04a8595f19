[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -Irtl --top fv_trig --blackboxed-module fakeregfile_64x64 rtl/gz_pkg.sv rtl/common/gz_delay.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_64x64.sv rtl/gz_trig.sv dv/formal/fv_trig.sv
# The event RAM holds only data, so its macro is cut out and its read data are free.
cutpoint -blackbox
prep -top fv_trig

[files]
rtl/gz_assert.svh ../../rtl/gz_assert.svh
rtl/gz_pkg.sv ../../rtl/gz_pkg.sv
rtl/common/gz_delay.sv ../../rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv ../../rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_64x64.sv ../../rtl/macros/fakeregfile_64x64.sv
rtl/gz_trig.sv ../../rtl/gz_trig.sv
dv/formal/fv_trig.sv fv_trig.sv
