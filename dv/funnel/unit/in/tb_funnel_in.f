-f dv/funnel/unit/tb_funnel_unit.f
rtl/funnel/gz_funnel_in.sv
dv/funnel/unit/in/tb_funnel_in_bench.sv
dv/funnel/unit/in/tb_funnel_in.sv
