# Hold buffer limit for timing repair

# Raise the resizer's hold buffer limit from its default of 20% of the
# instances. In a small unit nearly every output and short register path needs
# a hold buffer to cover the clock uncertainty and the hold margin, so the
# default limit is reached first and the flow stops at RSZ-0060. The hook is
# also sourced inside a procedure, so the limit is kept in a global.
set ::hold_buffer_percent 50

if {[llength [info commands ::repair_timing_helper_stock]] == 0} {
  rename ::repair_timing_helper ::repair_timing_helper_stock
  proc ::repair_timing_helper {args} {
    ::repair_timing_helper_stock -max_buffer_percent $::hold_buffer_percent {*}$args
  }
}
puts "hold repair: up to $::hold_buffer_percent% of the instances as hold buffers"
