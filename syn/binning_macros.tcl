# =============================================================================
# binning_macros.tcl : fixed cut RAM placement of etn_binning
# =============================================================================

# The M5 straps of the platform grid run every 5.4 um from the core edge, and
# the 512x8 and 64x20 RAMs are narrower than that, so a RAM placed freely can
# sit between two straps and get no supply. Every RAM is therefore placed on
# a 5.4 um slot, 0.81 um left of a strap pair, so that one VDD and one VSS
# strap cross its M4 rails. The channels are two or more slots wide, so every
# row left between two RAMs is crossed by a strap pair as well.

# -----------------------------------------------------------------------------
# Grid
# -----------------------------------------------------------------------------
set strap_pitch  5.4
set strap_inset  0.81
set pin_grid     0.048
set lane_width   22
set row_pitch    56.7
set first_slot   3
set first_row_y  21.6

# Slot and height within a lane for each step and column tile
set lane_layout {
  6,0 {0  0.0}
  6,1 {3  0.0}
  5,0 {6  0.0}
  4,0 {10 0.0}
  0,0 {16 0.0}
  1,0 {16 13.5}
  2,0 {19 0.0}
  3,0 {19 13.5}
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]

set placed 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_lane\\?\[(\d+)\\?\].*g_step\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]} $name -> lane step column]} {
    error "binning_macros: unexpected macro $name"
  }
  if {![dict exists $lane_layout $step,$column]} {
    error "binning_macros: no slot for $name"
  }
  lassign [dict get $lane_layout $step,$column] slot height

  # Lanes 0 to 3 on the left, 4 to 7 on the right
  set slot [expr {$first_slot + ($lane / 4) * $lane_width + $slot}]
  set x [expr {$core_x + $slot * $strap_pitch - $strap_inset}]
  set y [expr {$core_y + $first_row_y + ($lane % 4) * $row_pitch + $height}]

  # The RAM pins sit 0.012 um off a 0.048 um grid, as do the M4 and M5
  # tracks, so the origin is rounded to that grid. Off the tracks the router
  # found no access to the pins (DRT-0418) and failed on them.
  set x [expr {round($x / $pin_grid) * $pin_grid}]
  set y [expr {round($y / $pin_grid) * $pin_grid}]

  $inst setOrient R0
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus FIRM
  incr placed
}

if {$placed != 64} {
  error "binning_macros: placed $placed macros, expected 64"
}
puts "binning_macros: placed $placed macros"
