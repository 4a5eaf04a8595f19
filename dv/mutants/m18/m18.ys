# Both copies are flattened and matched by name. tgt_index is left out of the
# match because it differs, by design, in cycles where nothing hits.
read_slang -DSYNTHESIS -I{root}/rtl --top gz_match_dir {root}/rtl/gz_pkg.sv {root}/rtl/gz_hash_pkg.sv {root}/rtl/gz_match_pkg.sv {root}/rtl/common/gz_fifo.sv {root}/rtl/common/gz_dleft_choose.sv {here}/gz_ram_1p_box.sv {root}/rtl/gz_match_dir.sv
prep -top gz_match_dir
flatten
rename gz_match_dir gold
design -stash gold

read_slang -DSYNTHESIS -I{root}/rtl --top gz_match_dir_mutant {root}/rtl/gz_pkg.sv {root}/rtl/gz_hash_pkg.sv {root}/rtl/gz_match_pkg.sv {root}/rtl/common/gz_fifo.sv {root}/rtl/common/gz_dleft_choose.sv {here}/gz_ram_1p_box.sv {gate}
prep -top gz_match_dir_mutant
flatten
rename gz_match_dir_mutant gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist {here}/blacklist.txt gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 4
equiv_status -assert
