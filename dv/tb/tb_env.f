dv/tb/gz_bus_if.sv
dv/tb/gz_regmap_pkg.sv
dv/tb/gz_model_pkg.sv
dv/tb/gz_axi_pkg.sv
dv/tb/gz_env_pkg.sv
dv/tb/gz_trace_check_pkg.sv
+incdir+dv/tests
dv/tests/gz_tests_pkg.sv
dv/tb/tb_top.sv
