dv/lat/tb/gz_lat_regmap_pkg.sv
dv/lat/tb/gz_lat_if.sv
dv/lat/tb/gz_lat_model_pkg.sv
dv/lat/tb/gz_lat_env_pkg.sv
+incdir+dv/lat/tests
dv/lat/tests/gz_lat_tests_pkg.sv
dv/lat/tb/tb_lat.sv
