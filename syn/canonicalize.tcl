# =============================================================================
# canonicalize.tcl : dissolve the AND-OR cell wrapper into its parents
# =============================================================================

# The slang front end keeps every instance as its own module, so each
# etn_and_or3 becomes one module per bit (14,112 in the bin selects of the
# default build). Yosys fsm_opt and memory_dff slow down with the module count
# and synthesis took about an hour, so the wrapper is inlined here. Its
# library cell is kept as placed.
set wrappers [tee -q -s result.string select -list-mod etn_and_or3*]
if {[llength $wrappers] > 0} {
  setattr -mod -set keep_hierarchy 1 * etn_and_or3* %d
  flatten -noscopeinfo
  setattr -mod -unset keep_hierarchy *
  hierarchy -top $::env(DESIGN_NAME)
}
puts "canonicalize.tcl: inlined [llength $wrappers] etn_and_or3 modules"

# A unit laid out alone has interface ports named like csr.run, which the
# placer and the SDC cannot name, so they become csr_run
if {$::env(DESIGN_NAME) ne "etn_top"} {
  yosys rename -unescape $::env(DESIGN_NAME)/x:*
}

# Binning laid out over its lane blocks takes each lane from the block's
# abstract. The front end gives every lane instance a module of its own, so
# the first is renamed to the black box etn_bin_lane, every lane instance is
# pointed at it and the other modules are deleted. The lane's Liberty view is kept out of the synthesis libraries, because
# the front end then passes the lane's parameters to the black box and the
# hierarchy check refuses them.
if {$::env(DESIGN_NAME) eq "etn_binning" && [info exists ::env(ETN_LANE_ABSTRACT)]
    && $::env(ETN_LANE_ABSTRACT) ne ""} {
  set lanes [lsort [tee -q -s result.string select -list-mod etn_bin_lane*]]
  if {[llength $lanes] != 8} {
    error "canonicalize.tcl: expected 8 lane modules, found [llength $lanes]"
  }
  yosys rename [lindex $lanes 0] etn_bin_lane
  foreach lane $lanes {
    yosys chtype -map $lane etn_bin_lane
  }
  foreach lane [lrange $lanes 1 end] {
    yosys delete $lane
  }
  yosys blackbox etn_bin_lane
  puts "canonicalize.tcl: lanes taken as the hard block etn_bin_lane"
}
