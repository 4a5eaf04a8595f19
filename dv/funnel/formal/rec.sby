[tasks]
control
data
reach

[options]
control: mode prove
data: mode prove
data: depth 4
reach: mode cover
reach: depth 20

[engines]
control: abc pdr
data: smtbmc yices
reach: smtbmc yices

[script]
# Three inputs. The control task closes by PDR. The data task closes by
# 4-induction on the harness's skid buffer invariants, with the control
# properties assumed; the record data are free in every bit. The reach task
# shows within 20 steps of reset an old record written, a record taken behind
# one held and one being written, and an input granted after the longest wait.
control: read_slang -DFORMAL -DFV_CONTROL -Irtl --top fv_rec rtl/funnel/gz_funnel_pkg.sv rtl/funnel/gz_funnel_in.sv rtl/funnel/gz_funnel_arb.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_rec.sv
data: read_slang -DFORMAL -Irtl --top fv_rec rtl/funnel/gz_funnel_pkg.sv rtl/funnel/gz_funnel_in.sv rtl/funnel/gz_funnel_arb.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_rec.sv
reach: read_slang -DFORMAL -DFV_REACH -Irtl --top fv_rec rtl/funnel/gz_funnel_pkg.sv rtl/funnel/gz_funnel_in.sv rtl/funnel/gz_funnel_arb.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_rec.sv
# read_slang keeps the anyseq attribute but drives the wire with x, so the
# free record data are given a driver of their own here.
setundef -anyseq a:anyseq %ci1
prep -top fv_rec

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/funnel/gz_funnel_pkg.sv ../../../rtl/funnel/gz_funnel_pkg.sv
rtl/funnel/gz_funnel_in.sv ../../../rtl/funnel/gz_funnel_in.sv
rtl/funnel/gz_funnel_arb.sv ../../../rtl/funnel/gz_funnel_arb.sv
dv/funnel/formal/fv_models.sv fv_models.sv
dv/funnel/formal/fv_rec.sv fv_rec.sv
