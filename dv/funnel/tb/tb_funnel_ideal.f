// The testbench around the model's stand-in instead of the design.
+define+FUNNEL_IDEAL
dv/funnel/tb/gz_funnel_model_pkg.sv
dv/funnel/tb/tb_funnel_ideal.sv
dv/funnel/tb/gz_funnel_if.sv
dv/funnel/tb/gz_funnel_env_pkg.sv
+incdir+dv/funnel/tests
dv/funnel/tests/gz_funnel_tests_pkg.sv
dv/funnel/tb/tb_funnel.sv
