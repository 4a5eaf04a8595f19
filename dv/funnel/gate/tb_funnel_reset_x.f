-f rtl/gz_macros_sim.f
dv/funnel/tb/gz_funnel_model_pkg.sv
dv/funnel/gate/tb_funnel_reset_x.sv
