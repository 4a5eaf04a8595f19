+incdir+rtl
rtl/lat/gz_lat_pkg.sv
rtl/lat/gz_lat_port.sv
dv/lat/unit/port/tb_lat_port.sv
