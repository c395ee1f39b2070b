# =============================================================================
# corners.tcl : worst setup and hold path at each corner
# =============================================================================

# Runs after the final report, on the extracted parasitics. The flow's own
# report gives the worst slack over all corners only.
set corners_report $::env(REPORTS_DIR)/6_corners.rpt
set handle [open $corners_report w]
close $handle

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set handle [open $corners_report a]
    puts $handle "== corner $corner $check"
    close $handle
    report_checks -corner $corner -path_delay $delay -digits 1 \
      -fields {slew cap fanout} >> $corners_report
  }
}
