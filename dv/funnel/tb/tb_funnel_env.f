dv/funnel/tb/gz_funnel_model_pkg.sv
dv/funnel/tb/gz_funnel_if.sv
dv/funnel/tb/gz_funnel_env_pkg.sv
+incdir+dv/funnel/tests
dv/funnel/tests/gz_funnel_tests_pkg.sv
dv/funnel/tb/tb_funnel.sv
