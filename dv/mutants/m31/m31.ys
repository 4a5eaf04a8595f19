# The trace writer against a copy whose stream bit is free while the writer is
# disabled, which is all that the m31 register file changes (see regs_miter.sv).
# Both copies are flattened and matched by name. The stream bit and the two
# room terms built from it without the enable are left out of the match.
read_slang -DSYNTHESIS -I{root}/rtl --top trace_view -G Free=0 {root}/rtl/gz_pkg.sv {root}/rtl/common/gz_fifo.sv {root}/rtl/gz_trace_intake.sv {root}/rtl/gz_trace.sv {here}/trace_view.sv
prep -top trace_view
memory_map
opt_clean
flatten
rename trace_view gold
design -stash gold

read_slang -DSYNTHESIS -I{root}/rtl --top trace_view -G Free=1 {root}/rtl/gz_pkg.sv {root}/rtl/common/gz_fifo.sv {root}/rtl/gz_trace_intake.sv {root}/rtl/gz_trace.sv {here}/trace_view.sv
prep -top trace_view
memory_map
opt_clean
flatten
rename trace_view gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist {here}/blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 4
equiv_status -assert
