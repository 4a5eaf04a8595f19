[tasks]
prove_d3 d3
prove_d4 d4

[options]
mode prove

[engines]
abc pdr

[script]
d3: read_slang -DFORMAL -Irtl -GDepth=3 --top fv_fifo rtl/common/gz_fifo.sv dv/formal/fv_fifo.sv
d4: read_slang -DFORMAL -Irtl -GDepth=4 --top fv_fifo rtl/common/gz_fifo.sv dv/formal/fv_fifo.sv
prep -top fv_fifo

[files]
rtl/gz_assert.svh ../../rtl/gz_assert.svh
rtl/common/gz_fifo.sv ../../rtl/common/gz_fifo.sv
dv/formal/fv_fifo.sv fv_fifo.sv
