[tasks]
bmc
reach
clear_race
restart_error

[options]
bmc: mode bmc
clear_race: mode bmc
restart_error: mode bmc
reach: mode cover
reach: depth 40
bmc: depth 25
clear_race: depth 20
restart_error: depth 25

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DFORMAL -Irtl --top fv_trace rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace.sv dv/formal/fv_trace.sv
reach: read_slang -DFORMAL -Irtl --top fv_trace rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace.sv dv/formal/fv_trace.sv
clear_race: read_slang -DFORMAL -DFV_CLEAR_RACE -Irtl --top fv_trace rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace.sv dv/formal/fv_trace.sv
restart_error: read_slang -DFORMAL -DFV_RESTART_ERROR -Irtl --top fv_trace rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace.sv dv/formal/fv_trace.sv
prep -top fv_trace

[files]
rtl/gz_assert.svh ../../rtl/gz_assert.svh
rtl/gz_pkg.sv ../../rtl/gz_pkg.sv
rtl/common/gz_fifo.sv ../../rtl/common/gz_fifo.sv
rtl/gz_trace.sv ../../rtl/gz_trace.sv
dv/formal/fv_trace.sv fv_trace.sv
