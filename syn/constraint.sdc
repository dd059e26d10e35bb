# =============================================================================
# constraint.sdc : Etna-BDT timing constraints, 400 MHz core clock
# =============================================================================

# The design is etn_top, or one unit when a unit is laid out alone
set design [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "etn_top"}]
current_design $design

set clk_name      core_clock
set clk_port_name clk
set clk_period    2500
set in_max_pct    0.50
set out_max_pct   0.50

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Port delays are taken against a virtual clock whose source latency stands
# for the clock tree of the logic on the other side of each port. That logic
# is clocked from the same balanced tree as the block, so it sees the edge
# about as late as the block's own flops. The same figure is the ideal
# latency of the core clock before clock tree synthesis, after which the
# propagated tree replaces it. The insertion delays measured in the unit
# layouts are given in the measured results.
set io_clock_name  io_clock
set tree_latency   200
create_clock -name $io_clock_name -period $clk_period
set_clock_latency -source $tree_latency [get_clocks $io_clock_name]
set_clock_latency $tree_latency [get_clocks $clk_name]

# Hold at a boundary between units. The driving unit is checked to hold its
# output until hold_meet after the virtual edge, and the receiving unit
# assumes no earlier change, so the two minimum delays add up to zero and no
# part of the boundary is left unchecked. The meeting point sits 50 ps before
# the edge because the unit trees run about a third faster at BC, where
# outputs launch earliest, than at WC, where inputs capture latest.
set hold_meet     -50
set in_min_delay  $hold_meet
set out_min_delay [expr {-$hold_meet}]

# Port delays
set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]
set_input_delay -max [expr {$clk_period * $in_max_pct}] -clock $io_clock_name $data_inputs
set_input_delay -min $in_min_delay -clock $io_clock_name $data_inputs
set_output_delay -max [expr {$clk_period * $out_max_pct}] -clock $io_clock_name [all_outputs]
set_output_delay -min $out_min_delay -clock $io_clock_name [all_outputs]

# The reset comes from the synchronizer flop beside the block, so it arrives
# early in the cycle. It gates the valids, readies and irq combinationally,
# because they must be low in every cycle in which rst_n is low.
set rst_max_pct 0.10
set_input_delay -max [expr {$clk_period * $rst_max_pct}] -clock $io_clock_name [get_ports rst_n]

# =============================================================================
# Unit port budgets
# =============================================================================
# A unit laid out alone is timed at its own ports. A path between two units
# is split at the boundary: the output delay of the driving unit leaves
# (period - delay) to its own side and the input delay of the receiving unit
# leaves (period - delay) to its side. Every other port keeps half the period
# at each end, which the registered boundaries meet with margin. The rows
# below are the paths that pass through a unit from an input to an output
# without a register, and the ends of those paths, so each chain of units adds
# up to one period at most.
proc unit_budget {direction pattern max_delay} {
  set sense [expr {$direction eq "input" ? "input" : "output"}]
  set ports [get_ports -quiet -filter "direction == $sense" $pattern]
  if {[llength $ports] == 0} {
    error "constraint.sdc: no port matches $pattern in [current_design]"
  }
  set_${direction}_delay -max $max_delay -clock io_clock $ports
}

switch -- $design {
  etn_axi_port {
    # read request, source to pins: source 800, port 450, pins 1250
    unit_budget input  {loader_rd_ar* play_rd_ar* loader_rd_enabled play_rd_enabled} 800
    # grant back to the source: source 800, port 700, source 1000
    unit_budget output {loader_rd_arready loader_rd_arshown}               1000
    unit_budget output {play_rd_arready play_rd_arshown}                   1000
    # read data from registers, the receiver keeps 2000
    unit_budget output {loader_rd_r* play_rd_r*}                           2000
    # write address queue: port 500, spy 500, port 1500
    unit_budget output spy_wr_awready                                      2000
    unit_budget input  {spy_wr_awvalid spy_wr_awaddr* spy_wr_awlen*}       1000
    # write data, spy to pins: spy 1000, port 250, pins 1250
    unit_budget input  {spy_wr_wvalid spy_wr_wdata* spy_wr_wlast}          1000
    # write ready, pins to the spy's output stage: pins 1250, port 200, spy 1050
    unit_budget output spy_wr_wready                                       1050
  }
  etn_model_loader {
    unit_budget output {axi_arvalid axi_araddr* axi_arlen* axi_enabled}    1700
    unit_budget input  {axi_arready axi_arshown}                           1500
    unit_budget input  {axi_rvalid axi_rdata* axi_rresp* axi_rlast}        500
    # ABORT from the register flops to the done, error and commit pulses:
    # registers 1250, loader 750, registers or event input 500
    unit_budget output {csr_load_done csr_load_err model_bank_commit}     500
    # LOAD from the register flops, or the pending swap from the event input,
    # to the injection take that clears ARM: registers or event input 1250,
    # loader 750, registers 500
    unit_budget output csr_inject_take                                     500
    # bank being read, used in the same cycle: loader 1250 or registers 500,
    # event input 415 or 1165, loader 835
    unit_budget input  model_bank_reading*                                 1665
  }
  etn_playback {
    unit_budget output {axi_arvalid axi_araddr* axi_arlen* axi_enabled}    1700
    unit_budget input  {axi_arready axi_arshown}                           1500
    unit_budget input  {axi_rvalid axi_rdata* axi_rresp* axi_rlast}        500
    # settings from register flops, busy back to the registers: 500, 800, 1200
    unit_budget input  {csr_play_en csr_play_lines* csr_play_frames*}      500
    unit_budget output csr_play_busy                                       1200
    # frame start to the source flag: event input 1550, playback 250,
    # registers 700
    unit_budget input  play_start                                          1550
    unit_budget output csr_play_src                                        700
    # source select to the event input and back: 700, 850, 950
    unit_budget output play_source                                         1800
    unit_budget input  play_take                                           1550
  }
  etn_event_in {
    # BX and orbit counts follow the orbit length: registers 500, event input
    # 1250, registers 750
    unit_budget input  csr_orbit_len*                                      500
    # scrub window to the scrub decision and the bank being read by the
    # loader: registers 500, event input 1165, loader 835
    unit_budget input  {csr_scrub_en csr_scrub_first* csr_scrub_last*}    500
    unit_budget output {csr_orbit* csr_bx*}                               750
    unit_budget input  play_source                                         700
    unit_budget output play_take                                           950
    unit_budget output play_start                                          950
    # loader's bank valid and busy flags or the orbit length to the bank
    # being read by the loader: loader 1250 or registers 500, event input 415
    # or 1165, loader 835
    unit_budget output model_bank_reading*                                 835
    # commit pulse after the loader's ABORT gate: registers 1250, loader 750,
    # event input 500
    unit_budget input  model_bank_commit                                   2000
  }
  etn_regs {
    unit_budget output {csr_orbit_len* csr_play_en csr_play_lines* csr_play_frames*} 2000
    unit_budget output {csr_scrub_en csr_scrub_first* csr_scrub_last*}    2000
    unit_budget input  {csr_orbit* csr_bx*}                               1750
    unit_budget input  csr_play_busy                                       1300
    unit_budget input  csr_play_src                                        1800
    unit_budget input  {csr_load_done csr_load_err csr_inject_take}        2000
  }
  etn_spy {
    unit_budget input  axi_awready                                         500
    unit_budget output {axi_awvalid axi_awaddr* axi_awlen*}                1500
    unit_budget output {axi_wvalid axi_wdata* axi_wlast}                   1500
    unit_budget input  axi_wready                                          1450
  }
}
