# =============================================================================
# binning_macros.tcl : fixed RAM and lane placement of etn_binning
# =============================================================================

# The M5 straps of the platform grid run every 5.4 um from the core edge, and
# the 512x8 and 64x20 RAMs are narrower than that, so a RAM placed freely can
# sit between two straps and get no supply. Every RAM is therefore placed on
# a 5.4 um slot, 0.81 um left of a strap pair, so that one VDD and one VSS
# strap cross its M4 rails. RAMs side by side leave a gap of at least 10 um,
# so every row left between them is crossed by a strap pair as well.

# Each lane is a column of its step 0 to 5 RAMs with the 2048x39 RAM of step
# 6 to its right. Every RAM has its pins on the left edge, with the read data
# at the bottom and the address above it, so steps 0 to 5 are stacked upwards
# and each read path runs from a RAM through its compare to the address of
# the next step just above. Step 5 sits at the top, beside the address pins
# of step 6. The four RAMs of the cut queue, which write every lane, sit in a
# row at the middle of the core, between the lower and the upper four lanes.

# -----------------------------------------------------------------------------
# Grid
# -----------------------------------------------------------------------------
set strap_pitch  5.4
set strap_inset  0.81
set pin_grid     0.048
set lane_width   12
set lane_pitch_y 194.2
set first_slot   2
set first_row_y  5.4

# Slot and height within a lane for each step and column tile
set lane_layout {
  0,0 {0    0.0}
  1,0 {0   13.5}
  2,0 {0   27.0}
  3,0 {0   40.5}
  4,0 {0   64.8}
  5,0 {0  124.6}
  5,1 {3  124.6}
  6,0 {6    0.0}
}

# Slot and height in the core for each column tile of the cut queue
set queue_layout {
  0 {20 172.0}
  1 {23 172.0}
  2 {26 172.0}
  3 {29 172.0}
}

# Laid out as hard blocks, each lane is one column of RAMs on its own die and
# etn_binning places the eight blocks in the same two rows of four, with the
# queue in the channel between the rows. Block origins sit on a 4.32 um grid,
# a whole number of M4 and M5 tracks and of rows, so the block pins stay on
# the tracks of etn_binning. Every lane pin is on the bottom edge of the
# block, so the lower row is turned over (MX) and the pins of both rows face
# the channel, where the clock tree can be buffered up to each clock pin.
set block_grid    4.32
set block_x0      6.0
set block_pitch_x 96.0
set block_y0      6.0
set block_pitch_y 244.0
set hier_queue_y  210.0

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
set design $::env(DESIGN_NAME)
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]

# Instance names, with or without escaped brackets
set lane_name  {g_lane\\?\[(\d+)\\?\].*g_step\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]}
set step_name  {^g_step\\?\[(\d+)\\?\].*g_col\\?\[(\d+)\\?\]}
set block_name {g_lane\\?\[(\d+)\\?\]}
set queue_name {^u_queue/u_rows/g_row\\?\[0\\?\]\.g_col\\?\[(\d+)\\?\]\.g_m\.u_mac$}

# Hierarchical when the lanes are blocks
set hier 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "etn_bin_lane"} {
    set hier 1
  }
}

set placed {}
set boxes  {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  set grid $pin_grid
  set orient R0

  if {$design eq "etn_bin_lane"} {
    # The lane alone, as a hard block
    if {![regexp $step_name $name -> step column]} {
      error "binning_macros: unexpected macro $name"
    }
    set key lane0,$step,$column
    if {![dict exists $lane_layout $step,$column]} {
      error "binning_macros: no slot for $name"
    }
    lassign [dict get $lane_layout $step,$column] slot height
    set x [expr {$core_x + ($first_slot + $slot) * $strap_pitch - $strap_inset}]
    set y [expr {$core_y + $first_row_y + $height}]
  } elseif {[$master getName] eq "etn_bin_lane"} {
    # A lane block of the hierarchical layout
    if {![regexp $block_name $name -> lane]} {
      error "binning_macros: unexpected lane block $name"
    }
    set key block$lane
    set x [expr {$core_x + $block_x0 + ($lane % 4) * $block_pitch_x}]
    set y [expr {$core_y + $block_y0 + ($lane / 4) * $block_pitch_y}]
    set grid $block_grid
    if {$lane < 4} {
      set orient MX
    }
  } elseif {[regexp $queue_name $name -> column]} {
    set key queue$column
    if {![dict exists $queue_layout $column]} {
      error "binning_macros: no slot for $name"
    }
    lassign [dict get $queue_layout $column] slot height
    set x [expr {$core_x + $slot * $strap_pitch - $strap_inset}]
    set y [expr {$core_y + $first_row_y + $height}]
    if {$hier} {
      set y [expr {$core_y + $hier_queue_y}]
    }
  } elseif {[regexp $lane_name $name -> lane step column]} {
    set key lane$lane,$step,$column
    if {![dict exists $lane_layout $step,$column]} {
      error "binning_macros: no slot for $name"
    }
    lassign [dict get $lane_layout $step,$column] slot height

    # Lanes 0 to 3 in the lower row, 4 to 7 in the upper row
    set slot   [expr {$first_slot + ($lane % 4) * $lane_width + $slot}]
    set height [expr {($lane / 4) * $lane_pitch_y + $height}]
    set x [expr {$core_x + $slot * $strap_pitch - $strap_inset}]
    set y [expr {$core_y + $first_row_y + $height}]
  } else {
    error "binning_macros: unexpected macro $name"
  }
  if {[lsearch -exact $placed $key] >= 0} {
    error "binning_macros: second macro for $key ($name)"
  }

  # The RAM pins sit 0.012 um off a 0.048 um grid, as do the M4 and M5
  # tracks, so the origin is rounded to that grid. Off the tracks the router
  # found no access to the pins (DRT-0418) and failed on them.
  set x [expr {round($x / $grid) * $grid}]
  set y [expr {round($y / $grid) * $grid}]

  $inst setOrient $orient
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus FIRM

  # Inside the core
  set box [$inst getBBox]
  if {[$box xMin] < [$core xMin] || [$box yMin] < [$core yMin]
      || [$box xMax] > [$core xMax] || [$box yMax] > [$core yMax]} {
    error "binning_macros: $name lies outside the core"
  }
  lappend placed $key
  lappend boxes [list $name [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
}

# No two RAMs overlap
foreach first $boxes {
  lassign $first name x0 y0 x1 y1
  foreach second $boxes {
    lassign $second other u0 v0 u1 v1
    if {$name ne $other && $x0 < $u1 && $u0 < $x1 && $y0 < $v1 && $v0 < $y1} {
      error "binning_macros: $name overlaps $other"
    }
  }
}

if {$design eq "etn_bin_lane"} {
  set expected [dict size $lane_layout]
} elseif {$hier} {
  set expected [expr {8 + [dict size $queue_layout]}]
} else {
  set expected [expr {8 * [dict size $lane_layout] + [dict size $queue_layout]}]
}
if {[llength $placed] != $expected} {
  error "binning_macros: placed [llength $placed] macros, expected $expected"
}
puts "binning_macros: placed [llength $placed] macros"
