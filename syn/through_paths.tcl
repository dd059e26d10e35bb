# =============================================================================
# through_paths.tcl : unit paths from an input to an output
# =============================================================================

# Run through the flow's own "run" target on a synthesized unit. Every port
# gets zero delay, so each path listed passes from an input to an output with
# no register and needs a row in the unit port budgets of constraint.sdc.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set clock [lindex [all_clocks] 0]
set_input_delay 0 -clock $clock [all_inputs]
set_output_delay 0 -clock $clock [all_outputs]
report_checks -from [all_inputs] -to [all_outputs] -group_path_count 60 \
  -endpoint_path_count 3 -unique_paths_to_endpoint -format full -corner WC
