[options]
mode prove

[engines]
abc pdr

[script]
# The properties compare the read data with the histogram units' own outputs
# in the cycle after the read, so they do not depend on the contents of the
# count RAMs: the register file macros are black boxes with free read data.
read_slang -DFORMAL -Irtl --top fv_hist --blackboxed-module fakeregfile_128x64 rtl/lat/gz_lat_pkg.sv rtl/common/gz_delay.sv rtl/common/gz_rf_1r1w.sv rtl/macros/fakeregfile_128x64.sv rtl/lat/gz_lat_hist.sv rtl/lat/gz_lat_stats.sv rtl/lat/gz_lat_regs_cfg.sv rtl/lat/gz_lat_regs_stat.sv rtl/lat/gz_lat_regs.sv dv/lat/formal/fv_hist.sv
cutpoint -blackbox
prep -top fv_hist

[files]
rtl/gz_assert.svh ../../../rtl/gz_assert.svh
rtl/lat/gz_lat_pkg.sv ../../../rtl/lat/gz_lat_pkg.sv
rtl/common/gz_delay.sv ../../../rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv ../../../rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_128x64.sv ../../../rtl/macros/fakeregfile_128x64.sv
rtl/lat/gz_lat_hist.sv ../../../rtl/lat/gz_lat_hist.sv
rtl/lat/gz_lat_stats.sv ../../../rtl/lat/gz_lat_stats.sv
rtl/lat/gz_lat_regs_cfg.sv ../../../rtl/lat/gz_lat_regs_cfg.sv
rtl/lat/gz_lat_regs_stat.sv ../../../rtl/lat/gz_lat_regs_stat.sv
rtl/lat/gz_lat_regs.sv ../../../rtl/lat/gz_lat_regs.sv
dv/lat/formal/fv_hist.sv fv_hist.sv
