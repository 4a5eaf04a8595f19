-f dv/gate/macros.f
dv/gate/tb_reset_x.sv
