+incdir+rtl
+incdir+dv/funnel/unit
rtl/funnel/gz_funnel_pkg.sv
dv/funnel/unit/tb_funnel_unit_pkg.sv
dv/funnel/unit/tb_funnel_watchdog.sv
dv/funnel/unit/tb_funnel_sizes.sv
