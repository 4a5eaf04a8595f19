-f dv/funnel/unit/tb_funnel_unit.f
rtl/funnel/gz_funnel_cap.sv
dv/funnel/unit/cap/tb_funnel_cap.sv
dv/funnel/unit/cap/tb_funnel_cap_small.sv
