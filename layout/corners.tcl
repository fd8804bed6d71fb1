# =============================================================================
# corners.tcl : routed timing by corner, after the final report
# =============================================================================

# The flow's metrics give the worst slack over all corners. These reports give
# the worst paths of each corner for setup and hold, with the parasitics of the
# final report still loaded.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -digits 2 \
      > $::env(REPORTS_DIR)/6_${check}_${corner}.rpt
  }
}
