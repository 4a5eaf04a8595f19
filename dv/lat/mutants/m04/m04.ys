# Both copies are built with IdW 4 and 64 slots, flattened and matched by
# name. Every field of count_upd is assigned after its default, so the state
# of the two copies is the same and equiv_simple proves the pair.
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
equiv_make gold gate equiv
hierarchy -top equiv
delete t:gz_rf_core*
setundef -undriven -expose
async2sync
equiv_simple
equiv_status -assert
