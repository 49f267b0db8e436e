# The stage metrics are skipped for run time, and the final ones are kept for
# syn/pnr_check.py.
set ::env(SKIP_REPORT_METRICS) 0
