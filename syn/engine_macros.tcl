# =============================================================================
# engine_macros.tcl : fixed node and leaf RAM placement of etn_engine
# =============================================================================

# The level-5 node RAMs (512x8) are narrower than the 5.4 um pitch of the M5
# straps, so a RAM placed freely can sit between two straps and get no supply.
# Every RAM is therefore placed on a 5.4 um slot, 0.81 um left of a strap
# pair, so that one VDD and one VSS strap cross its M4 rails. The channels are
# three slots wide, so every row left between two RAMs is crossed by a strap
# pair as well.

# Every RAM has its pins on the left edge, with the read data at the bottom
# and the address above it. Levels 0 to 3 are stacked upwards in the first
# column and levels 4 and 5 sit in the next columns at the top, next to the
# address pins of the leaf RAMs, so that each read path runs from a RAM
# through the bin select of its level to the RAM of the next level nearby.

# -----------------------------------------------------------------------------
# Grid
# -----------------------------------------------------------------------------
set strap_pitch 5.4
set strap_inset 0.81
set pin_grid    0.048

# Slot and height in the core for each table, level and bank
set layout {
  node0       {6   21.6}
  node1       {6   43.8}
  node2       {6   77.2}
  node3,0,0   {6  116.2}
  node3,1,0   {6  155.2}
  node4,0,0   {11  99.4}
  node4,1,0   {11 146.8}
  node5,0,0   {16  99.4}
  node5,0,1   {20  99.4}
  node5,1,0   {16 146.8}
  node5,1,1   {20 146.8}
  leaf0       {24  21.6}
  leaf1       {31  21.6}
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]

# Instance names, with or without escaped brackets
set regfile_name {^g_level\\?\[(\d+)\\?\]\.u_level/g_regfile\.u_nodes/}
set bank_name    {^g_level\\?\[(\d+)\\?\]\.u_level/g_banks\.g_bank\\?\[(\d+)\\?\]\.g_(?:regfile|ram)\.u_nodes/}
set leaf_name    {^g_leaf_bank\\?\[(\d+)\\?\]\.u_leaves/}
set tile_name    {g_row\\?\[0\\?\]\.g_col\\?\[(\d+)\\?\]\.g_m\.u_mac$}

set placed {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]

  if {[regexp $regfile_name$tile_name $name -> level column] && $column == 0} {
    set key node$level
  } elseif {[regexp $bank_name$tile_name $name -> level bank column]} {
    set key node$level,$bank,$column
  } elseif {[regexp $leaf_name$tile_name $name -> bank column] && $column == 0} {
    set key leaf$bank
  } else {
    error "engine_macros: unexpected macro $name"
  }
  if {![dict exists $layout $key]} {
    error "engine_macros: no slot for $name"
  }
  if {[lsearch -exact $placed $key] >= 0} {
    error "engine_macros: second macro for $key ($name)"
  }
  lassign [dict get $layout $key] slot height

  set x [expr {$core_x + $slot * $strap_pitch - $strap_inset}]
  set y [expr {$core_y + $height}]

  # The RAM pins sit 0.012 um off a 0.048 um grid, as do the M4 and M5
  # tracks, so the origin is rounded to that grid. Off the tracks the router
  # finds no access to the pins (DRT-0418).
  set x [expr {round($x / $pin_grid) * $pin_grid}]
  set y [expr {round($y / $pin_grid) * $pin_grid}]

  $inst setOrient R0
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus FIRM

  # Inside the core
  set box [$inst getBBox]
  if {[$box xMin] < [$core xMin] || [$box yMin] < [$core yMin]
      || [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax]} {
    error "engine_macros: $name at $key lies outside the core"
  }
  lappend placed $key
}

if {[llength $placed] != [dict size $layout]} {
  error "engine_macros: placed [llength $placed] macros, expected [dict size $layout]"
}
puts "engine_macros: placed [llength $placed] macros"
