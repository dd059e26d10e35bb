# =============================================================================
# pins_lane_block.tcl : pin edge of the binning lane as a hard block
# =============================================================================

# Every pin of the lane goes on its bottom edge, beside the step 0 RAM and
# the read data of the step 6 RAM, with the clock pin at the middle of that
# edge. etn_binning turns the lower row of lanes over (MX), so the pins of
# both rows face the channel between them, where the clock tree of
# etn_binning can be buffered right up to each clock pin.
set lane_width [expr {double([[[ord::get_db_block] getDieArea] dx]) \
                        / [[ord::get_db_block] getDbUnitsPerMicron]}]
set clock_x    [expr {$lane_width / 2}]

set signals {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name ne "clk"} {
    lappend signals $name
  }
}

set_io_pin_constraint -pin_names {clk} \
  -region bottom:[expr {$clock_x - 1}]-[expr {$clock_x + 1}]
set_io_pin_constraint -pin_names $signals -region bottom:*
