[tasks]
write
free
post
data

[options]
mode prove
data: depth 4

[engines]
write: abc pdr
free: abc pdr
post: abc pdr
data: smtbmc yices

[script]
write: read_slang -DFORMAL -DFV_WRITE -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_buf.sv
free: read_slang -DFORMAL -DFV_FREE -DFV_ENTRIES=4 -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_buf.sv
post: read_slang -DFORMAL -DFV_POST -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_buf.sv
data: read_slang -DFORMAL -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_buf.sv
# read_slang keeps the anyseq attribute but drives the wire with x, so the
# free record data are given a driver of their own here.
setundef -anyseq a:anyseq %ci1
prep -top fv_buf

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/funnel/gz_funnel_pkg.sv ../../../rtl/funnel/gz_funnel_pkg.sv
rtl/common/gz_ram_1p.sv ../../../rtl/common/gz_ram_1p.sv
# The macro model serves the simulator run only, which takes 1,024 entries.
rtl/macros/fakeram7_2048x39.sv ../../../rtl/macros/fakeram7_2048x39.sv
rtl/funnel/gz_funnel_arb.sv ../../../rtl/funnel/gz_funnel_arb.sv
rtl/funnel/gz_funnel_cap.sv ../../../rtl/funnel/gz_funnel_cap.sv
rtl/funnel/gz_funnel_buf.sv ../../../rtl/funnel/gz_funnel_buf.sv
dv/funnel/formal/fv_buf.sv fv_buf.sv
