-f rtl/funnel/gz_funnel_sim.f
-f dv/funnel/tb/tb_funnel_env.f
