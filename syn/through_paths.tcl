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

# One line for each input port that reaches an output
set found 0
foreach port [get_ports -filter "direction == input" *] {
  set paths [find_timing_paths -from $port -to [all_outputs] -group_path_count 10000 \
               -endpoint_path_count 1 -corner WC]
  set ends {}
  foreach path $paths {
    lappend ends [get_full_name [get_property $path endpoint]]
  }
  if {[llength $ends] > 0} {
    puts "through: [get_full_name $port] -> [lsort -unique $ends]"
    incr found
  }
}
puts "through: $found inputs reach an output"
