[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 20
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
# The cover run shows that a PULSE raises trig_o and halts a monitor, that
# an ARM can fall between an event and its effect edge, that a trigger high
# at the end of reset is an event and that a capture trigger is reached,
# all within 16 steps of reset.
# The trigger ports do not depend on the trace buffer's contents, so its
# RAM macros are black boxes with free read data.
read_slang -DFORMAL -Irtl --top fv_cti_top --blackboxed-module fakeram7_2048x39 rtl/funnel/gz_funnel_pkg.sv rtl/common/gz_ram_1p.sv rtl/common/gz_rst_sync.sv rtl/macros/fakeram7_2048x39.sv rtl/funnel/gz_funnel_in.sv rtl/funnel/gz_funnel_arb.sv rtl/funnel/gz_funnel_trq.sv rtl/funnel/gz_funnel_cti.sv rtl/funnel/gz_funnel_cap.sv rtl/funnel/gz_funnel_buf.sv rtl/funnel/gz_funnel_regs.sv rtl/funnel/gz_funnel.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_cti_top.sv
cutpoint -blackbox
# k-induction over twenty steps. Induction alone needs about eight (the
# four edges of the matrix and an APB write), with the shadow and applied
# masks, the decode flops and the reset synchronizer tied to the harness's
# model, so the proof is unbounded. The longer base case reaches a mask
# write, an ARM and an event after reset, so a fault there gives a trace.
prep -top fv_cti_top

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/funnel/gz_funnel_pkg.sv ../../../rtl/funnel/gz_funnel_pkg.sv
rtl/common/gz_ram_1p.sv ../../../rtl/common/gz_ram_1p.sv
rtl/common/gz_rst_sync.sv ../../../rtl/common/gz_rst_sync.sv
rtl/macros/fakeram7_2048x39.sv ../../../rtl/macros/fakeram7_2048x39.sv
rtl/funnel/gz_funnel_in.sv ../../../rtl/funnel/gz_funnel_in.sv
rtl/funnel/gz_funnel_arb.sv ../../../rtl/funnel/gz_funnel_arb.sv
rtl/funnel/gz_funnel_trq.sv ../../../rtl/funnel/gz_funnel_trq.sv
rtl/funnel/gz_funnel_cti.sv ../../../rtl/funnel/gz_funnel_cti.sv
rtl/funnel/gz_funnel_cap.sv ../../../rtl/funnel/gz_funnel_cap.sv
rtl/funnel/gz_funnel_buf.sv ../../../rtl/funnel/gz_funnel_buf.sv
rtl/funnel/gz_funnel_regs.sv ../../../rtl/funnel/gz_funnel_regs.sv
rtl/funnel/gz_funnel.sv ../../../rtl/funnel/gz_funnel.sv
dv/funnel/formal/fv_models.sv fv_models.sv
dv/funnel/formal/fv_cti_top.sv fv_cti_top.sv
