+incdir+rtl
rtl/lat/gz_lat_pkg.sv
rtl/lat/gz_lat_regs_cfg.sv
rtl/lat/gz_lat_regs_stat.sv
rtl/lat/gz_lat_regs.sv
dv/lat/unit/regs/tb_lat_regs.sv
