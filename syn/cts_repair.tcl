# =============================================================================
# cts_repair.tcl : timing repair after clock tree synthesis, wider allowance
# =============================================================================

# Run as the flow's POST_CTS_TCL with SKIP_CTS_REPAIR_TIMING set, in place of
# the flow's own repair, which stops at 20 % of the instances in buffers. A
# repair that stops at its allowance is run again, up to ETN_REPAIR_PASSES
# times, each time against the instances of the design as it then is.
set passes $::env(ETN_REPAIR_PASSES)
for {set pass 1} {$pass <= $passes} {incr pass} {
  set failed [catch { repair_timing_helper -max_buffer_percent 100 } msg]
  if { !$failed } {
    break
  }
  if { ![string match "*RSZ-0060*" $msg] || $pass == $passes } {
    error "cts_repair: $msg"
  }
  puts "cts_repair: pass $pass stopped at its buffer allowance"
}

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the repair: $msg"
}
check_placement -verbose
