[tasks]
bmc
reach
prove
prove_small

[options]
bmc: mode bmc
bmc: depth 25
reach: mode cover
reach: depth 40
prove: mode prove
prove: depth 3
prove_small: mode prove
prove_small: depth 3

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DFORMAL -Irtl --top fv_trace -G ReadJumps=0 rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace_intake.sv rtl/gz_trace.sv dv/formal/fv_trace.sv
reach: read_slang -DFORMAL -Irtl --top fv_trace rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace_intake.sv rtl/gz_trace.sv dv/formal/fv_trace.sv
prove: read_slang -DFORMAL -DFV_PROVE -Irtl --top fv_trace rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace_intake.sv rtl/gz_trace.sv dv/formal/fv_trace.sv
prove_small: read_slang -DFORMAL -DFV_PROVE -Irtl --top fv_trace -G Slots=2 -G MaxBurst=2 -G BufDepth=4 -G IssueBeats=2 -G FlushWait=2 rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace_intake.sv rtl/gz_trace.sv dv/formal/fv_trace.sv
prep -top fv_trace

[files]
rtl/gz_assert.svh ../../rtl/gz_assert.svh
rtl/gz_pkg.sv ../../rtl/gz_pkg.sv
rtl/common/gz_fifo.sv ../../rtl/common/gz_fifo.sv
rtl/gz_trace_intake.sv ../../rtl/gz_trace_intake.sv
rtl/gz_trace.sv ../../rtl/gz_trace.sv
dv/formal/fv_trace.sv fv_trace.sv
