# Both copies are flattened and matched by name. req5_q and req6_q are left
# out of the match, because their taken bit differs while the request is not
# valid. Every read of taken is gated by the live bit, which holds valid.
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
equiv_make -blacklist {here}/blacklist.txt gold gate equiv
hierarchy -top equiv
delete t:gz_rf_core*
setundef -undriven -expose
async2sync
equiv_simple -seq 2
equiv_induct -seq 4
equiv_status -assert
