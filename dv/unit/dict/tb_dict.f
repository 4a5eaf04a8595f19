+incdir+rtl
rtl/gz_pkg.sv
rtl/gz_hash_pkg.sv
rtl/common/gz_delay.sv
rtl/common/gz_rf_1r1w.sv
rtl/common/gz_dleft_choose.sv
rtl/common/gz_dleft_stash.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/gz_probe.sv
rtl/gz_dict_run.sv
rtl/gz_dict.sv
dv/unit/dict/tb_dict.sv
