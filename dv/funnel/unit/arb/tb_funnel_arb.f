-f dv/funnel/unit/tb_funnel_unit.f
rtl/funnel/gz_funnel_arb.sv
dv/funnel/unit/arb/tb_funnel_arb_bench.sv
dv/funnel/unit/arb/tb_funnel_arb.sv
