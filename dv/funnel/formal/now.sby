[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
# The counter is proved equal to a plain 64-bit count by k-induction, which
# starts from every state that meets the helper, so the carry into the upper
# half and the wrap lie inside the proof although no run reaches them. No
# cover run is kept, because the first carry lies 2^32 edges after reset.
read_slang -DFORMAL -Irtl --top fv_now rtl/funnel/gz_funnel_pkg.sv rtl/funnel/gz_funnel_cap.sv dv/funnel/formal/fv_models.sv dv/funnel/formal/fv_now.sv
prep -top fv_now

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/funnel/gz_funnel_pkg.sv ../../../rtl/funnel/gz_funnel_pkg.sv
rtl/funnel/gz_funnel_cap.sv ../../../rtl/funnel/gz_funnel_cap.sv
dv/funnel/formal/fv_models.sv fv_models.sv
dv/funnel/formal/fv_now.sv fv_now.sv
