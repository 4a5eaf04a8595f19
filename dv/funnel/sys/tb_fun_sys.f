+define+LAT_SMALL
+define+GZ_SIG_BITS=4
-f rtl/funnel/gz_funnel_sim.f
-f rtl/gz_ela.f
-f rtl/lat/gz_lat.f
dv/tb/gz_bus_if.sv
dv/tb/gz_regmap_pkg.sv
dv/tb/gz_model_pkg.sv
dv/tb/gz_axi_pkg.sv
dv/tb/gz_env_pkg.sv
dv/lat/tb/gz_lat_regmap_pkg.sv
dv/lat/tb/gz_lat_if.sv
dv/lat/tb/gz_lat_model_pkg.sv
dv/lat/tb/gz_lat_env_pkg.sv
-f dv/funnel/sys/tb_fun_env.f
dv/funnel/sys/fun_sys_lat_pkg.sv
dv/funnel/sys/fun_sys_ela_pkg.sv
dv/funnel/sys/fun_sys_mon_pkg.sv
dv/funnel/sys/tb_fun_sys.sv
