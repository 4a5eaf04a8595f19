-f rtl/funnel/gz_funnel.f
-f rtl/gz_macros_sim.f
