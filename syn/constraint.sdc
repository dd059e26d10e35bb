# =============================================================================
# constraint.sdc : Etna-BDT timing constraints, 400 MHz core clock
# =============================================================================

current_design etn_top

set clk_name      core_clock
set clk_port_name clk
set clk_period    2500
set in_max_pct    0.50
set in_min_pct    0.05
set out_max_pct   0.50
set out_min_pct   0.05

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Port delays
set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]
set_input_delay -max [expr {$clk_period * $in_max_pct}] -clock $clk_name $data_inputs
set_input_delay -min [expr {$clk_period * $in_min_pct}] -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * $out_max_pct}] -clock $clk_name [all_outputs]
set_output_delay -min [expr {$clk_period * $out_min_pct}] -clock $clk_name [all_outputs]

# The reset comes from the synchronizer flop beside the block, so it arrives
# early in the cycle. It gates the valids, readies and irq combinationally,
# because they must be low in every cycle in which rst_n is low.
set rst_max_pct 0.10
set_input_delay -max [expr {$clk_period * $rst_max_pct}] -clock $clk_name [get_ports rst_n]
