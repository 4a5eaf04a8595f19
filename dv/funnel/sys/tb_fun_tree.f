-f rtl/funnel/gz_funnel_sim.f
-f dv/funnel/sys/tb_fun_env.f
dv/funnel/sys/tb_fun_tree.sv
