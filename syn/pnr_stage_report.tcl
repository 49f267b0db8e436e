source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(KMAP_STAGE_DB).odb $::env(KMAP_STAGE_DB).sdc
estimate_parasitics -placement

set ::env(REPORTS_DIR) $::env(REPORTS_DIR)/$::env(KMAP_STAGE)
file mkdir $::env(REPORTS_DIR)
source [file join [file dirname [info script]] pnr_report.tcl]
report_design_area
