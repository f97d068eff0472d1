# worst setup at the slow corner and worst hold at the fast corner
set prefix [file join $::env(REPORTS_DIR) nks_${nks_stage}]
report_checks -path_delay max -scenes WC -format end -group_path_count 1 > ${prefix}_setup_wc.rpt
report_checks -path_delay min -scenes BC -format end -group_path_count 1 > ${prefix}_hold_bc.rpt
report_checks -path_delay max -scenes WC -format end -slack_max 0 -group_path_count 1000000 \
  > ${prefix}_setup_wc_failing.rpt
report_checks -path_delay min -scenes BC -format end -slack_max 0 -group_path_count 1000000 \
  > ${prefix}_hold_bc_failing.rpt
