# HOLD REPAIR PAST THE BUFFER CAP
# The flow's repair after the clock tree stops adding hold buffers at the repair's default
# cap of a fifth of the cells. Where hold still misses the margin after it, hold repair runs
# once more with the cap of UNV_HOLD_BUFFER_PERCENT. It takes no setup slack from paths that
# would then miss setup.

set margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)] && $::env(HOLD_SLACK_MARGIN) ne ""} {
  set margin $::env(HOLD_SLACK_MARGIN)
}
set cap $::env(UNV_HOLD_BUFFER_PERCENT)

# Worst hold slack over the corners
set worst {}
foreach corner $::env(CORNERS) {
  set slack [worst_slack -min -corner $corner]
  puts "hold_repair: worst hold slack at $corner before: $slack"
  if {$worst eq "" || $slack < $worst} {
    set worst $slack
  }
}

if {$worst < $margin} {
  log_cmd repair_timing -hold -hold_margin $margin -max_buffer_percent $cap -verbose
  set result [catch {detailed_placement} message]
  if {$result != 0} {
    error "hold_repair: detailed placement failed: $message"
  }
  check_placement -verbose
  foreach corner $::env(CORNERS) {
    puts "hold_repair: worst hold slack at $corner after: [worst_slack -min -corner $corner]"
  }
  puts "hold_repair: worst setup slack after: [worst_slack -max]"
} else {
  puts "hold_repair: hold meets the margin of $margin ps, no second repair"
}
