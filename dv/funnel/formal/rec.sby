[tasks]
control
data

[options]
mode prove
data: depth 4

[engines]
control: abc pdr
data: smtbmc yices

[script]
control: read_slang -DFORMAL -DFV_CONTROL -Irtl --top fv_rec rtl/funnel/gz_funnel_pkg.sv rtl/funnel/gz_funnel_in.sv rtl/funnel/gz_funnel_arb.sv dv/funnel/formal/fv_rec.sv
data: read_slang -DFORMAL -Irtl --top fv_rec rtl/funnel/gz_funnel_pkg.sv rtl/funnel/gz_funnel_in.sv rtl/funnel/gz_funnel_arb.sv dv/funnel/formal/fv_rec.sv
# read_slang keeps the anyseq attribute but drives the wire with x, so the
# free record data are given a driver of their own here.
setundef -anyseq a:anyseq %ci1
prep -top fv_rec

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/funnel/gz_funnel_pkg.sv ../../../rtl/funnel/gz_funnel_pkg.sv
rtl/funnel/gz_funnel_in.sv ../../../rtl/funnel/gz_funnel_in.sv
rtl/funnel/gz_funnel_arb.sv ../../../rtl/funnel/gz_funnel_arb.sv
dv/funnel/formal/fv_rec.sv fv_rec.sv
