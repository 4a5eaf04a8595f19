+incdir+rtl

// PACKAGES
rtl/gz_pkg.sv
rtl/gz_hash_pkg.sv

// COMMON
rtl/common/gz_delay.sv
rtl/common/gz_fifo.sv
rtl/common/gz_ram_1p.sv
rtl/common/gz_rf_1r1w.sv
rtl/common/gz_rst_sync.sv

// UNITS
rtl/gz_probe.sv
rtl/gz_dict.sv
rtl/gz_trans.sv
rtl/gz_trig.sv
rtl/gz_ctrl.sv
rtl/gz_regs.sv
rtl/gz_ela.sv
