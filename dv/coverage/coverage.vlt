`verilator_config

// line and branch figures are taken on the RTL only, the cover points stay on
coverage_off -file "dv/*"
