[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -Irtl --top miter rtl/gz_pkg.sv gz_regs_cmd_box.sv rtl/gz_regs_tbl.sv rtl/gz_regs_stat.sv rtl/gz_regs.sv gate.sv regs_miter.sv
prep -top miter

[files]
rtl/gz_assert.svh
rtl/gz_pkg.sv
gz_regs_cmd_box.sv
rtl/gz_regs_tbl.sv
rtl/gz_regs_stat.sv
rtl/gz_regs.sv
gate.sv
regs_miter.sv
