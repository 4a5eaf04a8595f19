# Both copies are built with IdW 4 and 64 slots, flattened and matched by
# name. write_slot_q is left out of the match, because it differs in the first
# cycle after reset, while write_q is low, and so is the RAM's raw write
# address. The address the RAM core sees, zeroed without a write, is matched.
read_slang -DSYNTHESIS -I{root}/rtl -G IdW=4 -G Slots=64 --top gz_lat_table {root}/rtl/lat/gz_lat_pkg.sv {here}/../gz_rf_1r1w_box.sv {root}/rtl/lat/gz_lat_untracked.sv {root}/rtl/lat/gz_lat_table.sv
prep -top gz_lat_table
flatten
rename gz_lat_table gold
design -stash gold

read_slang -DSYNTHESIS -I{root}/rtl -G IdW=4 -G Slots=64 --top gz_lat_table_mutant {root}/rtl/lat/gz_lat_pkg.sv {here}/../gz_rf_1r1w_box.sv {root}/rtl/lat/gz_lat_untracked.sv {gate}
prep -top gz_lat_table_mutant
flatten
rename gz_lat_table_mutant gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist {here}/blacklist.txt gold gate equiv
hierarchy -top equiv
delete t:gz_rf_core*
setundef -undriven -expose
async2sync
equiv_simple -seq 2
equiv_induct -seq 4
equiv_status -assert
