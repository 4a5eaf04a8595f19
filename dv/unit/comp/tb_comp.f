+incdir+rtl
+incdir+dv/unit/comp
rtl/gz_pkg.sv
rtl/gz_comp_pkg.sv
rtl/gz_idle.sv
rtl/gz_comp_core.sv
rtl/gz_comp_queue.sv
rtl/gz_comp.sv
dv/unit/comp/tb_comp.sv
