+define+SMALL
-f dv/lat/unit/regs/tb_lat_regs.f
