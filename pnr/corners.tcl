# CORNER FIGURES
# The flow's own reports give the worst slack over all corners. The report reader
# wants each corner by itself, and the routing state of the finished layout.
set corner_report [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]
foreach corner $::env(CORNERS) {
  puts $corner_report [format "corner %s setup_ws %.4f setup_tns %.4f hold_ws %.4f hold_tns %.4f" \
    $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}
puts $corner_report "routed [design_is_routed]"
close $corner_report
