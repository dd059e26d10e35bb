# =============================================================================
# cts_repair.tcl : timing repair after clock tree synthesis, wider allowance
# =============================================================================

# Run as the flow's POST_CTS_TCL with SKIP_CTS_REPAIR_TIMING set, in place of
# the flow's own repair, which stops at 20 % of the instances in buffers
repair_timing_helper -max_buffer_percent $::env(ETN_REPAIR_BUFFER_PERCENT)

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed after the repair: $msg"
}
check_placement -verbose
