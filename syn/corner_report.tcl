# Worst setup and hold path per corner after routing

set corner_file $::env(REPORTS_DIR)/6_corners.rpt
file delete -force $corner_file
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set marker [open $corner_file a]
    puts $marker "=== corner $corner $check"
    close $marker
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
      -format full_clock -digits 3 >> $corner_file
  }
}
set marker [open $corner_file a]
puts $marker "=== routed [design_is_routed]"
close $marker
puts "corner paths written to $corner_file"
