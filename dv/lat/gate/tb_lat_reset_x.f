-f rtl/gz_macros_sim.f
dv/lat/tb/gz_lat_regmap_pkg.sv
dv/lat/gate/tb_lat_reset_x.sv
