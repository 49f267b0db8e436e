source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement

set ::env(REPORTS_DIR) $::env(REPORTS_DIR)/cts
file mkdir $::env(REPORTS_DIR)
source [file join [file dirname [info script]] pnr_report.tcl]
report_design_area
