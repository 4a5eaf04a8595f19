// Top-level testbench around a netlist of gz_lat, which the runner adds
+define+GZ_NETLIST
-f rtl/gz_macros_sim.f
-f dv/lat/tb/tb_lat_env.f
