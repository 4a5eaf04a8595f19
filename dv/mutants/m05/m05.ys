# Both copies are flattened and matched by name. s4_first_q and s4_cls are
# left out of the match, because they differ while stage 4 holds no slot.
# The RAMs that equiv_make shares between the copies are cut into free inputs
# for the induction, which has no model of a black box.
read_slang -DSYNTHESIS -I{root}/rtl --top gz_dict_run {root}/rtl/gz_pkg.sv {here}/gz_rf_1r1w_box.sv {root}/rtl/gz_dict_run.sv
prep -top gz_dict_run
flatten
rename gz_dict_run gold
design -stash gold

read_slang -DSYNTHESIS -I{root}/rtl --top gz_dict_run_mutant {root}/rtl/gz_pkg.sv {here}/gz_rf_1r1w_box.sv {gate}
prep -top gz_dict_run_mutant
flatten
rename gz_dict_run_mutant gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist {here}/blacklist.txt gold gate equiv
hierarchy -top equiv
delete t:gz_rf_1r1w*
setundef -undriven -expose
async2sync
equiv_simple -seq 2
equiv_induct -seq 4
equiv_status -assert
