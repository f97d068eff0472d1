# worst setup and hold at each corner, and every failing endpoint
set prefix [file join $::env(REPORTS_DIR) nks_${nks_stage}]
foreach {check delay} {setup max hold min} {
  foreach scene {WC BC} {
    set name ${prefix}_${check}_[string tolower $scene]
    report_checks -path_delay $delay -scenes $scene -format end -group_path_count 1 > ${name}.rpt
    report_checks -path_delay $delay -scenes $scene -format end -slack_max 0 -group_path_count 1000000 \
      > ${name}_failing.rpt
  }
}
