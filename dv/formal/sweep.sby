[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -Irtl --top fv_sweep rtl/gz_pkg.sv rtl/gz_sweep.sv dv/formal/fv_sweep.sv
prep -top fv_sweep

[files]
rtl/gz_assert.svh ../../rtl/gz_assert.svh
rtl/gz_pkg.sv ../../rtl/gz_pkg.sv
rtl/gz_sweep.sv ../../rtl/gz_sweep.sv
dv/formal/fv_sweep.sv fv_sweep.sv
