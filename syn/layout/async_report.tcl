# Recovery and removal after the clock tree
estimate_parasitics -placement
report_check_types -recovery -removal -format end -no_line_splits > $::env(REPORTS_DIR)/4_async.rpt
report_check_types -recovery -removal -violators -format end -no_line_splits >> $::env(REPORTS_DIR)/4_async.rpt
