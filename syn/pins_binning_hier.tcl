# =============================================================================
# pins_binning_hier.tcl : clock pin of etn_binning over its lane blocks
# =============================================================================

# The clock pin sits at the left end of the channel between the two rows of
# lanes, which faces every lane clock pin, so the trunk of the tree runs
# along the channel with buffers all the way. Through the narrow gaps between
# lanes it reached the lane pins 600 to 860 ps after the clock pin.
set die      [[ord::get_db_block] getDieArea]
set dbu      [[ord::get_db_block] getDbUnitsPerMicron]
set middle_y [expr {double([$die yMin] + [$die yMax]) / 2 / $dbu}]

set_io_pin_constraint -pin_names {clk} \
  -region left:[expr {$middle_y - 4}]-[expr {$middle_y + 4}]
