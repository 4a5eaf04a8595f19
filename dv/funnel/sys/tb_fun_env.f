dv/funnel/unit/tb_funnel_unit_pkg.sv
dv/funnel/tb/gz_funnel_model_pkg.sv
dv/funnel/tb/gz_funnel_if.sv
dv/funnel/tb/gz_funnel_env_pkg.sv
dv/funnel/sys/fun_sys_funnel.sv
dv/funnel/unit/tb_funnel_watchdog.sv
dv/funnel/sys/fun_trig_if.sv
dv/funnel/sys/fun_sys_pkg.sv
