[tasks]
write
free
free_wide
post
post_full
full
full_wide
data
reach

[options]
write: mode prove
free: mode prove
free_wide: mode prove
post: mode prove
post_full: mode prove
full: mode prove
full_wide: mode prove
data: mode prove
reach: mode cover
reach: depth 24
free: depth 2
free_wide: depth 2
full: depth 2
full_wide: depth 2
data: depth 2

[engines]
write: abc pdr
free: smtbmc yices
free_wide: smtbmc yices
post: abc pdr
post_full: abc pdr
full: smtbmc yices
full_wide: smtbmc yices
data: smtbmc yices
reach: smtbmc yices

[script]
# Every task is an unbounded proof. The write and post_full tasks take 1,024
# entries, the smallest the specification allows, and close by PDR; their
# properties do not read the RAM, so the macros are black boxes with free
# read data. post_full takes POST_COUNT up to 7 only, as PDR did not close
# the whole range there in fourteen minutes; the post task takes it whole on eight
# entries. The other tasks take eight entries, so each bank is four words of
# the RAM wrapper's flop form. The free and data tasks close by 2-induction
# on the harness's FIFO and RAM invariants, with the write properties assumed
# in the data task. free_wide repeats the free task on 32 entries. The full
# task proves the stop when full, the hold without room and the stop reasons
# by 2-induction on the FIFO invariants, with the harness's capture record
# and post count tied to the capture control; full_wide repeats it on 32
# entries. The macro tiling is in no proof. PDR needed nine and a half minutes for the free task
# on eight entries, and induction did not close it on 1,024 in ten minutes.
# The reach task shows within 24 steps of reset a full FIFO, a stop when full
# after the capture record, a stop after the largest post count, a read that
# waits for a write, a grant at the edge after a free, a read of written data
# in circular mode and a grant in hold mode at the edge after the buffer was
# full.
write: read_slang -DFORMAL -DFV_WRITE -DFV_ENTRIES=1024 -Irtl --top fv_buf --blackboxed-module fakeram7_2048x39 rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/macros/fakeram7_2048x39.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
free: read_slang -DFORMAL -DFV_FREE -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
post: read_slang -DFORMAL -DFV_POST -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
free_wide: read_slang -DFORMAL -DFV_FREE -DFV_ENTRIES=32 -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
full: read_slang -DFORMAL -DFV_FULL -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
full_wide: read_slang -DFORMAL -DFV_FULL -DFV_ENTRIES=32 -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
post_full: read_slang -DFORMAL -DFV_POST -DFV_SHORT_POST -DFV_ENTRIES=1024 -Irtl --top fv_buf --blackboxed-module fakeram7_2048x39 rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/macros/fakeram7_2048x39.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
data: read_slang -DFORMAL -DFV_DATA -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
reach: read_slang -DFORMAL -DFV_REACH -Irtl --top fv_buf rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_buf.sv
# read_slang keeps the anyseq attribute but drives the wire with x, so the
# free record data are given a driver of their own here.
setundef -anyseq a:anyseq %ci1
write: cutpoint -blackbox
post_full: cutpoint -blackbox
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
dv/funnel/formal/fv_models.sv fv_models.sv
dv/funnel/formal/fv_buf.sv fv_buf.sv
