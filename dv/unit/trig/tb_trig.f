+incdir+rtl
rtl/gz_pkg.sv
rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gz_trig.sv
rtl/gz_ctrl.sv
dv/unit/trig/tb_trig.sv
