[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 10
reach: mode cover
reach: depth 16

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
# The cover run shows that every source at one edge, a halt event on an
# upward channel, a merge at the falling edge of trig_o, a capture beside
# queued records, a partial loss and a marked record at the queue head are
# reached within 16 steps of reset, so these cases lie inside the proof.
# k-induction over ten steps, longer than the four edges in which the
# matrix's pipeline is refilled from its inputs; with the harness's queue
# occupancy, marked place and capture record helpers the proof is
# unbounded. Ten steps also let the base case carry a marked record to the
# queue head. Bitwuzla closes it several times faster than Yices.
read_slang -DFORMAL -Irtl --top fv_cti rtl/funnel/gz_funnel_pkg.sv rtl/funnel/gz_funnel_trq.sv rtl/funnel/gz_funnel_cti.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_cti.sv
prep -top fv_cti

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/funnel/gz_funnel_pkg.sv ../../../rtl/funnel/gz_funnel_pkg.sv
rtl/funnel/gz_funnel_trq.sv ../../../rtl/funnel/gz_funnel_trq.sv
rtl/funnel/gz_funnel_cti.sv ../../../rtl/funnel/gz_funnel_cti.sv
dv/funnel/formal/fv_models.sv fv_models.sv
dv/funnel/formal/fv_cti.sv fv_cti.sv
