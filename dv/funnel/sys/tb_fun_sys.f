+define+LAT_SMALL
-f rtl/funnel/gz_funnel_sim.f
-f rtl/lat/gz_lat.f
dv/lat/tb/gz_lat_regmap_pkg.sv
dv/lat/tb/gz_lat_if.sv
dv/lat/tb/gz_lat_model_pkg.sv
dv/lat/tb/gz_lat_env_pkg.sv
dv/funnel/sys/fun_port_if.sv
dv/funnel/sys/fun_trig_if.sv
dv/funnel/sys/fun_sys_pkg.sv
dv/funnel/sys/fun_sys_lat_pkg.sv
dv/funnel/sys/fun_sys_mon_pkg.sv
dv/funnel/sys/tb_fun_sys.sv
