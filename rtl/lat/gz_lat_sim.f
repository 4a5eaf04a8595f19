-f rtl/lat/gz_lat.f
-f rtl/gz_macros_sim.f
