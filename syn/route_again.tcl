# The first detailed route can stop with a few end-of-line violations beside
# macro pins and supply straps. A second call starts from its wires and
# usually clears them, so it runs whenever the DRC report is not empty.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_report] && [file size $drc_report] > 0 } {
  detailed_route {*}$::all_args
}
