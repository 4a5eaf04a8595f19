+incdir+rtl

rtl/gz_pkg.sv
rtl/gz_hash_pkg.sv
rtl/common/gz_rf_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/gz_trans_keys.sv
rtl/gz_trans.sv

dv/unit/trans/tb_trans_model_pkg.sv
dv/unit/trans/tb_trans.sv
