set_max_fanout 32 [current_design]
set ::sta_recovery_removal_checks_enabled 0
