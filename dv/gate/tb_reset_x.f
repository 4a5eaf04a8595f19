-f rtl/gz_macros_sim.f
dv/gate/tb_reset_x.sv
