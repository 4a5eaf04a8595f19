[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -Irtl --top miter rtl/gz_pkg.sv rtl/common/gz_fifo.sv rtl/gz_trace_intake.sv gate.sv miter.sv
prep -top miter

[files]
rtl/gz_assert.svh
rtl/gz_pkg.sv
rtl/common/gz_fifo.sv
rtl/gz_trace_intake.sv
gate.sv
miter.sv
