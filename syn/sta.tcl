# =============================================================================
# sta.tcl : setup timing of the synthesized netlist, slow corner
# =============================================================================

# Inputs
foreach name {ETN_NETLIST ETN_SDC ETN_LIBS} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts "sta.tcl: FAIL: $name is not set"
    exit 1
  }
}
set top        [expr {[info exists ::env(ETN_TOP)] ? $::env(ETN_TOP) : "etn_top"}]
set path_count [expr {[info exists ::env(ETN_PATHS)] ? $::env(ETN_PATHS) : 10}]
set netlist    $::env(ETN_NETLIST)
set sdc        $::env(ETN_SDC)
set libs       [regexp -all -inline {\S+} $::env(ETN_LIBS)]

foreach file [concat $libs [list $netlist $sdc]] {
  if {![file readable $file]} {
    puts "sta.tcl: FAIL: cannot read $file"
    exit 1
  }
}

# =============================================================================
# Design
# =============================================================================
# The ASAP7 libraries put timing groups on output ports, which are ignored
suppress_msg 1212

foreach lib $libs {
  read_liberty $lib
}
if {[catch {read_verilog $netlist; link_design $top} message]} {
  puts "sta.tcl: FAIL: $message"
  exit 1
}
read_sdc $sdc

# Outputs gated by reset, which have no budget under the port delays. The
# path objects die with the next constraint change, so only text is kept.
set reset_outputs {}
foreach path_end [find_timing_paths -path_delay max -from [get_ports rst_n] \
                    -to [all_outputs] -group_path_count 1000 -endpoint_path_count 1 \
                    -sort_by_slack] {
  lappend reset_outputs [list [get_full_name [get_property $path_end endpoint]] \
                           [get_property $path_end slack]]
}

# The reset input reaches every unit with no buffer tree until placement
# repair builds one, so its paths are cut here and timed after placement.
set_false_path -from [get_ports rst_n]

# =============================================================================
# Unit of a pin
# =============================================================================
proc unit_of {pin_name} {
  set parts [split $pin_name "/"]
  if {[llength $parts] < 2} {
    return "port"
  }
  set instance [lindex $parts 0]
  set cell [get_cells -quiet $instance]
  if {$cell eq ""} {
    return $instance
  }
  set module [lindex [split [get_property $cell ref_name] "\$"] 0]
  if {$module eq "etn_engine"} {
    return "engines ($instance)"
  }
  return $module
}

proc units_through {path_end} {
  set units {}
  foreach point [get_property $path_end points] {
    set unit [unit_of [get_full_name [get_property $point pin]]]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return [join $units " > "]
}

proc ps {value} {
  return [format "%.0f" $value]
}

# =============================================================================
# Summary
# =============================================================================
set period [get_property [get_clocks core_clock] period]
set worst  [worst_slack -max]
set total  [total_negative_slack -max]

puts ""
puts "Setup timing of $top at the WC (slow) corner, clock core_clock [ps $period] ps"
puts "Netlist: $netlist"
puts "SDC:     $sdc"
puts "Liberty: [llength $libs] files"
puts "Pre-placement: ideal clocks, no wire parasitics, no placement buffering."
puts "Not timed: paths from rst_n (unbuffered until placement), hold."
puts ""
puts [format "  %-28s %10s" "worst setup slack" "[ps $worst] ps"]
puts [format "  %-28s %10s" "total negative slack" "[ps $total] ps"]

# One path per endpoint, worst first
set path_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
                 -endpoint_path_count 1 -sort_by_slack]
if {[llength $path_ends] == 0} {
  puts "sta.tcl: FAIL: no timed setup path, check the SDC and the netlist"
  exit 1
}
set failing 0
foreach path_end $path_ends {
  if {[get_property $path_end slack] < 0} {
    incr failing
  }
}
puts [format "  %-28s %10d" "timed endpoints" [llength $path_ends]]
puts [format "  %-28s %10d" "failing endpoints" $failing]

# Endpoints per unit
array set unit_count {}
array set unit_failing {}
array set unit_path {}
foreach path_end $path_ends {
  set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
  regsub {^engines \(.*\)$} $unit "engines" unit
  if {![info exists unit_count($unit)]} {
    set unit_count($unit) 0
    set unit_failing($unit) 0
    set unit_path($unit) $path_end
  }
  incr unit_count($unit)
  if {[get_property $path_end slack] < 0} {
    incr unit_failing($unit)
  }
}

puts ""
puts "Worst setup slack by endpoint unit"
puts [format "  %-20s %9s %9s %9s  %s" "unit" "endpoints" "failing" "slack ps" "worst path"]
foreach unit [lsort [array names unit_count]] {
  set path_end $unit_path($unit)
  puts [format "  %-20s %9d %9d %9s  %s -> %s" $unit $unit_count($unit) \
          $unit_failing($unit) [ps [get_property $path_end slack]] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
  puts [format "  %-20s %9s %9s %9s  through %s" "" "" "" "" [units_through $path_end]]
}

# Reset to outputs
if {[llength $reset_outputs] > 0} {
  puts ""
  puts "Outputs gated combinationally by rst_n, not in the figures above"
  puts [format "  %-20s %9s" "output" "slack ps"]
  foreach output $reset_outputs {
    puts [format "  %-20s %9s" [lindex $output 0] [ps [lindex $output 1]]]
  }
}

# =============================================================================
# Critical paths
# =============================================================================
set worst_paths [find_timing_paths -path_delay max -group_path_count $path_count \
                   -endpoint_path_count 1 -sort_by_slack]
puts ""
puts "Top $path_count setup paths, one per endpoint"
set rank 0
foreach path_end $worst_paths {
  incr rank
  puts [format "%3d %8s ps  %s -> %s" $rank [ps [get_property $path_end slack]] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
  puts "             through [units_through $path_end]"
}

puts ""
report_checks -path_delay max -group_path_count 3 -format full -fields {fanout cap slew} -digits 0

if {$worst < 0} {
  puts "SETUP FAIL: worst slack [ps $worst] ps at [ps $period] ps, pre-placement"
  exit 1
}
puts "SETUP PASS: worst slack [ps $worst] ps at [ps $period] ps, pre-placement"
exit 0
