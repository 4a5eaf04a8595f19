+incdir+rtl

rtl/gz_pkg.sv
rtl/gz_sweep.sv

dv/unit/sweep/tb_sweep.sv
