-f rtl/lat/gz_lat_sim.f
-f dv/lat/tb/tb_lat_env.f
