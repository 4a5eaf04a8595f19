-f rtl/gz_ela.f
-f rtl/gz_macros_sim.f
