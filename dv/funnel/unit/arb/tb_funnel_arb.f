+incdir+rtl
rtl/funnel/gz_funnel_pkg.sv
rtl/funnel/gz_funnel_arb.sv
dv/funnel/unit/arb/tb_funnel_arb_bench.sv
dv/funnel/unit/arb/tb_funnel_arb.sv
