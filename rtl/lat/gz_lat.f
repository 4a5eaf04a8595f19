+incdir+rtl

// PACKAGES
rtl/lat/gz_lat_pkg.sv

// COMMON
rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv
rtl/common/gz_rst_sync.sv

// UNITS
rtl/lat/gz_lat_port.sv
rtl/lat/gz_lat_untracked.sv
rtl/lat/gz_lat_table.sv
rtl/lat/gz_lat_scan.sv
rtl/lat/gz_lat_hist.sv
rtl/lat/gz_lat_stats.sv
rtl/lat/gz_lat_evfifo.sv
rtl/lat/gz_lat_trig.sv
rtl/lat/gz_lat_regs_cfg.sv
rtl/lat/gz_lat_regs_stat.sv
rtl/lat/gz_lat_regs.sv
rtl/lat/gz_lat.sv
