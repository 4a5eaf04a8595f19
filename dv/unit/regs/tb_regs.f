+incdir+rtl
rtl/gz_pkg.sv
rtl/gz_regs_cmd.sv
rtl/gz_regs_tbl.sv
rtl/gz_regs_stat.sv
rtl/gz_regs.sv
dv/unit/regs/tb_regs.sv
