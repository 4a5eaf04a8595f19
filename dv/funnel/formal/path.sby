[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 24

[engines]
smtbmc yices

[script]
# Three inputs and eight entries, so each bank is four words of the RAM
# wrapper's flop form. The proof closes by 4-induction on the skid buffer
# invariants of the record harness, with the write pointer tied to the
# harness's write order, so it is unbounded. The reach task shows within 24
# steps of reset a tracked record written while another is still stored, an
# old record written, a record taken behind one held and one being written, a
# record written after the buffer wrapped and one written after a full buffer
# in FIFO mode held it back.
prove: read_slang -DFORMAL -Irtl --top fv_path rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_in.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_path.sv
reach: read_slang -DFORMAL -DFV_REACH -Irtl --top fv_path rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/funnel/gz_funnel_in.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_path.sv
# read_slang keeps the anyseq attribute but drives the wire with x, so the
# free record data are given a driver of their own here.
setundef -anyseq a:anyseq %ci1
prep -top fv_path

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/funnel/gz_funnel_pkg.sv ../../../rtl/funnel/gz_funnel_pkg.sv
rtl/common/gz_ram_1p.sv ../../../rtl/common/gz_ram_1p.sv
# The macro model serves the simulator run only, which takes 1,024 entries.
rtl/macros/fakeram7_2048x39.sv ../../../rtl/macros/fakeram7_2048x39.sv
rtl/funnel/gz_funnel_in.sv ../../../rtl/funnel/gz_funnel_in.sv
rtl/funnel/gz_funnel_arb.sv ../../../rtl/funnel/gz_funnel_arb.sv
rtl/funnel/gz_funnel_cap.sv ../../../rtl/funnel/gz_funnel_cap.sv
rtl/funnel/gz_funnel_buf.sv ../../../rtl/funnel/gz_funnel_buf.sv
dv/funnel/formal/fv_models.sv fv_models.sv
dv/funnel/formal/fv_path.sv fv_path.sv
