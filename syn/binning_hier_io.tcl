# =============================================================================
# binning_hier_io.tcl : clock pin of binning over its lane blocks
# =============================================================================

# The lane blocks fill the die but for the channel between their two rows,
# where every clock buffer must sit. A clock pin at a corner gave a first
# wire of about 300 um over the blocks and up to 800 ps of insertion delay at
# the lanes, so the pin is placed at the left end of that channel.
set_io_pin_constraint -pin_names {clk} -region left:222-236
