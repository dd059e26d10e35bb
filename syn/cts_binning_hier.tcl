# =============================================================================
# cts_binning_hier.tcl : lane clock trunk of etn_binning before clock tree synthesis
# =============================================================================

# The lane blocks are clocked from a buffered trunk built here, which runs
# along the channel from the clock pin with one buffer over each column of
# two lanes and one buffer beside each lane clock pin. Left to itself the
# tree builder drove four lanes, 290 um apart, from one buffer, and the lane
# pins saw the clock about 420 ps after the clock pin. The tree builder then
# balances only the flops and cut queue RAMs of etn_binning, below a root
# buffer of their own (CTS_ARGS names its net).
#
# The clock nets are routed on M6 and M7 (syn/grt_binning_hier.tcl), so they
# are estimated as M6 wire here. With the flow's generic clock wire, which
# has four times the resistance, the trunk came out 150 ps slower than the
# global route gave it, and the hold repair would have padded the features
# of the far lanes for a clock that never arrives that late.

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
# Heights on the 390 by 456 um die of syn/config.mk. The trunk runs above the
# halos of the cut queue RAMs, in the upper half of the channel, and the pin
# buffers sit in the first free row beside each row of lanes.
set trunk_cell   BUFx12f_ASAP7_75t_R
set trunk_step   100.0
set trunk_y      244.0
set lower_pin_y  208.5
set upper_pin_y  249.3

set_wire_rc -clock -layer M6

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set clock [$block findNet clk]
if {$clock eq "NULL"} {
  error "cts_binning_hier: no net clk"
}

proc place_buffer {inst x y} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus PLACED
}

proc add_buffer {cell name x y input output} {
  set block  [ord::get_db_block]
  set master [[ord::get_db] findMaster $cell]
  set inst   [odb::dbInst_create $block $master $name]
  [$inst findITerm A] connect $input
  set net [odb::dbNet_create $block $output]
  $net setSigType CLOCK
  [$inst findITerm Y] connect $net
  place_buffer $inst $x $y
  return $net
}

# -----------------------------------------------------------------------------
# Sinks
# -----------------------------------------------------------------------------
# Lane clock pins by column, and every other clock pin on the clock net
set columns {}
set others  {}
foreach iterm [$clock getITerms] {
  set inst [$iterm getInst]
  if {[[$inst getMaster] getName] eq "etn_bin_lane"} {
    set box [$iterm getBBox]
    set column [format %.1f [expr {double([$box xMin] + [$box xMax]) / 2 / $dbu}]]
    dict lappend columns $column $iterm
  } elseif {[$iterm isInputSignal]} {
    lappend others $iterm
  }
}
if {[dict size $columns] != 4} {
  error "cts_binning_hier: expected 4 lane columns, found [dict size $columns]"
}

# Pin of the die
set pin_box [[lindex [[$block findBTerm clk] getBPins] 0] getBBox]
set pin_x [expr {double([$pin_box xMax]) / $dbu}]
set pin_y [expr {double([$pin_box yMin] + [$pin_box yMax]) / 2 / $dbu}]

# -----------------------------------------------------------------------------
# Roots
# -----------------------------------------------------------------------------
# Every non-lane clock pin moves below the root of the flops
set top [add_buffer $trunk_cell clk_top_root [expr {$pin_x + 2}] [expr {$pin_y - 3}] $clock clk_top]
foreach iterm $others {
  $iterm disconnect
  $iterm connect $top
}

# -----------------------------------------------------------------------------
# Trunk
# -----------------------------------------------------------------------------
set index 0
set x     [expr {$pin_x + 2}]
set net   [add_buffer $trunk_cell lane_clk_trunk_$index $x $trunk_y $clock lane_clk_$index]

foreach column [lsort -real [dict keys $columns]] {
  # Repeaters up to the column
  while {$column - $x > $trunk_step * 1.2} {
    set x [expr {$x + $trunk_step}]
    incr index
    set net [add_buffer $trunk_cell lane_clk_trunk_$index $x $trunk_y $net lane_clk_$index]
  }
  set x $column
  incr index
  set net [add_buffer $trunk_cell lane_clk_trunk_$index $x $trunk_y $net lane_clk_$index]

  # One buffer beside each lane clock pin of the column
  foreach iterm [dict get $columns $column] {
    set box    [$iterm getBBox]
    set lane_y [expr {double([$box yMin] + [$box yMax]) / 2 / $dbu}]
    set row_y  [expr {$lane_y < $trunk_y ? $lower_pin_y : $upper_pin_y}]
    set lane   [[$iterm getInst] getName]
    regexp {(\d+)} $lane -> number
    set driven [add_buffer $trunk_cell lane_clk_driver_$number $column $row_y $net lane_clk_pin_$number]
    $iterm disconnect
    $iterm connect $driven
  }
}
global_connect
puts "cts_binning_hier: [expr {$index + 1}] trunk buffers, [llength $others] other clock pins below clk_top"
