-f rtl/gz_ela_sim.f
-f dv/tb/tb_env.f
