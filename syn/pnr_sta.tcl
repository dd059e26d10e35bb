# =============================================================================
# pnr_sta.tcl : corner timing and routing figures of the final layout
# =============================================================================

# Run through the flow's own "run" target, which sets the platform, the
# corners and the work folders.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Parasitics extracted by the finish step
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file readable $spef]} {
  puts "pnr: FAIL cannot read $spef"
  exit 1
}
read_spef $spef

proc figure {name value} {
  puts [format "pnr: %-24s %s" $name $value]
}

# =============================================================================
# Cells and nets
# =============================================================================
set block [ord::get_db_block]
set cells 0
set macros 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isFiller] || [$master isEndCap] || $type eq "CORE_WELLTAP"
            || [string match "TAPCELL*" [$master getName]]
            || [string match "DECAP*" [$master getName]]} {
    incr physical
  } else {
    incr cells
  }
}

# Signal nets with a driver and a load, by whether they carry wires
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 10} {
      puts "unrouted net [$net getName]"
    }
  } else {
    incr routed
  }
}

figure cells $cells
figure macros $macros
figure physical_cells $physical
figure routed_nets $routed
figure unrouted_nets $unrouted
report_design_area

# =============================================================================
# Timing per corner
# =============================================================================
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    figure "${corner}_${check}_wns" \
      [format "%.1f" [sta::worst_slack -corner $corner $min_max]]
    figure "${corner}_${check}_tns" \
      [format "%.1f" [sta::total_negative_slack -corner $corner $min_max]]
  }
}

# Insertion delay of the core clock, against the port delays' virtual clock
puts ""
report_clock_latency -clocks core_clock -digits 1

foreach corner $::env(CORNERS) {
  puts ""
  puts "Worst setup path, $corner"
  report_checks -corner $corner -path_delay max -format full_clock_expanded -digits 1
  puts ""
  puts "Worst hold path, $corner"
  report_checks -corner $corner -path_delay min -format full_clock_expanded -digits 1
}
