# =============================================================================
# grt_binning_hier.tcl : clock routing layers of etn_binning over its lane blocks
# =============================================================================

# The clock trunk runs 340 um along the channel to the far lanes. On M6 and
# M7 its wire has about a quarter of the resistance of the flow's clock wire
# estimate, and the lane blocks leave both layers free above them.
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) -clock M6-M7
