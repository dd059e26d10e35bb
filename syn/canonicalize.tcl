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
