[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -Irtl --top miter rtl/gz_pkg.sv rtl/gz_match_pkg.sv rtl/gz_match_ring.sv gate.sv gz_ram_1p_box.sv miter.sv
prep -top miter

[files]
rtl/gz_assert.svh
rtl/gz_pkg.sv
rtl/gz_match_pkg.sv
rtl/gz_match_ring.sv
gate.sv
gz_ram_1p_box.sv
miter.sv
