# Worst path per path group and corner after routing

# Stop when recovery and removal are not checked, because no reset pin would
# then appear in the report
if {!$::sta_recovery_removal_checks_enabled} {
  error "corner_report: recovery and removal checks are disabled"
}

set corner_file $::env(REPORTS_DIR)/6_corners.rpt
file delete -force $corner_file
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set marker [open $corner_file a]
    puts $marker "=== corner $corner $delay"
    close $marker
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
      -format full_clock -digits 3 >> $corner_file
  }
}
set marker [open $corner_file a]
puts $marker "=== routed [design_is_routed]"
close $marker
puts "corner paths written to $corner_file"
