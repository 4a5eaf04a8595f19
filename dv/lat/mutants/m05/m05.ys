# Both copies are flattened and matched by name, and every state bit is
# matched, so equiv_simple proves the pair without induction.
read_slang -DSYNTHESIS -I{root}/rtl --top gz_lat_stats {root}/rtl/lat/gz_lat_pkg.sv {root}/rtl/common/gz_delay.sv {here}/../gz_rf_1r1w_box.sv {root}/rtl/lat/gz_lat_hist.sv {root}/rtl/lat/gz_lat_stats.sv
prep -top gz_lat_stats
flatten
rename gz_lat_stats gold
design -stash gold

read_slang -DSYNTHESIS -I{root}/rtl --top gz_lat_stats_mutant {root}/rtl/lat/gz_lat_pkg.sv {root}/rtl/common/gz_delay.sv {here}/../gz_rf_1r1w_box.sv {root}/rtl/lat/gz_lat_hist.sv {gate}
prep -top gz_lat_stats_mutant
flatten
rename gz_lat_stats_mutant gate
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
