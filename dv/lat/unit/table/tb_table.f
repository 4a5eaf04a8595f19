+incdir+rtl
rtl/lat/gz_lat_pkg.sv
rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/lat/gz_lat_untracked.sv
rtl/lat/gz_lat_table.sv
dv/lat/unit/table/tb_table.sv
