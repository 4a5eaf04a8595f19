+incdir+rtl
rtl/funnel/gz_funnel_pkg.sv
rtl/funnel/gz_funnel_in.sv
dv/funnel/unit/in/tb_funnel_in_bench.sv
dv/funnel/unit/in/tb_funnel_in.sv
