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

# Port delays are taken against a virtual clock whose source latency stands
# for the clock tree of the logic on the other side of each port. That logic
# is clocked from the same balanced tree as the block, so it sees the edge
# about as late as the block's own flops. The same figure is the ideal
# latency of the core clock before clock tree synthesis, after which the
# propagated tree replaces it.
set io_clock_name  io_clock
set tree_latency   300
create_clock -name $io_clock_name -period $clk_period
set_clock_latency -source $tree_latency [get_clocks $io_clock_name]
set_clock_latency $tree_latency [get_clocks $clk_name]

# Port delays
set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]
set_input_delay -max [expr {$clk_period * $in_max_pct}] -clock $io_clock_name $data_inputs
set_input_delay -min [expr {$clk_period * $in_min_pct}] -clock $io_clock_name $data_inputs
set_output_delay -max [expr {$clk_period * $out_max_pct}] -clock $io_clock_name [all_outputs]
set_output_delay -min [expr {$clk_period * $out_min_pct}] -clock $io_clock_name [all_outputs]

# The reset comes from the synchronizer flop beside the block, so it arrives
# early in the cycle. It gates the valids, readies and irq combinationally,
# because they must be low in every cycle in which rst_n is low.
set rst_max_pct 0.10
set_input_delay -max [expr {$clk_period * $rst_max_pct}] -clock $io_clock_name [get_ports rst_n]
