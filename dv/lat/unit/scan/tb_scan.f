+incdir+rtl
rtl/lat/gz_lat_pkg.sv
rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/lat/gz_lat_scan.sv
dv/lat/unit/scan/tb_scan.sv
dv/lat/unit/scan/tb_scan_256.sv
