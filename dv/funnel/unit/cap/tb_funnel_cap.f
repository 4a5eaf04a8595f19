+incdir+rtl
rtl/funnel/gz_funnel_pkg.sv
rtl/funnel/gz_funnel_cap.sv
dv/funnel/unit/cap/tb_funnel_cap.sv
dv/funnel/unit/cap/tb_funnel_cap_small.sv
