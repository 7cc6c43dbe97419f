# Register file macros in columns, with their pins on the routing tracks

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

set core [$block getCoreArea]
set core_left [$core xMin]
set core_bottom [$core yMin]
set core_width [$core dx]
set core_height [$core dy]

set master [[lindex $macros 0 1] getMaster]
set macro_width [$master getWidth]
set macro_height [$master getHeight]

# Regions
#
# MACRO_COLUMN_REGIONS lists an instance, then the left and right edge of its
# region in percent of the core width, for each unit that holds macros. The
# macros of each unit get columns in their own region. Without it every
# macro shares one region, the whole core.
set regions {}
if { [info exists ::env(MACRO_COLUMN_REGIONS)] && $::env(MACRO_COLUMN_REGIONS) ne "" } {
  foreach {unit from to} $::env(MACRO_COLUMN_REGIONS) {
    set members {}
    foreach macro $macros {
      if { [regexp "^[string map {\\ {}} $unit]\[/.\]" [string map {\\ {}} [lindex $macro 0]]] } {
        lappend members $macro
      }
    }
    if { [llength $members] == 0 } {
      error "no macro of $unit for its region"
    }
    set left [expr { $core_left + round($core_width * $from / 100.0) }]
    set width [expr { round($core_width * ($to - $from) / 100.0) }]
    lappend regions [list $left $width $members]
  }
  set placed [tcl::mathop::+ {*}[lmap region $regions { llength [lindex $region 2] }]]
  if { $placed != [llength $macros] } {
    error "[llength $macros] macros, but $placed of them in a region"
  }
} else {
  lappend regions [list $core_left $core_width $macros]
}

# Stripe gaps of the platform grid
#
# The M5 supply pairs of the standard cell grid repeat every 5.4 um from
# 0.3 um inside the core and take 0.31 um. A pin edge is moved to the middle
# of the gap between two pairs, to keep the stripes and their vias clear of
# the pin access.
set stripe_pitch [ord::microns_to_dbu 5.4]
set stripe_gap_middle [expr { $core_left + [ord::microns_to_dbu 3.096] }]

proc track_origin_pitch { grid axis } {
  if { $axis eq "x" } {
    set coords [$grid getGridX]
  } else {
    set coords [$grid getGridY]
  }
  set origin [lindex $coords 0]
  return [list $origin [expr { [lindex $coords 1] - $origin }]]
}

proc snap_offset { value origin pitch } {
  set steps [expr { round(double($value - $origin) / $pitch) }]
  return [expr { $origin + $steps * $pitch - $value }]
}

set m5 [$tech findLayer M5]
lassign [track_origin_pitch [$block findTrackGrid $m5] x] m5_origin m5_pitch
lassign [track_origin_pitch [$block findTrackGrid [$tech findLayer M4]] y] m4_origin m4_pitch

# Placement
set gap [ord::microns_to_dbu 6.0]
set per_column [expr { max(1, ($core_height + $gap) / ($macro_height + $gap)) }]

foreach region $regions {
  lassign $region region_left region_width region_macros
  set count [llength $region_macros]
  set columns [expr { ($count + $per_column - 1) / $per_column }]
  set column_pitch [expr { $region_width / $columns }]

  set index 0
  for { set column 0 } { $column < $columns } { incr column } {
    set left_over [expr { $count - $index }]
    set in_column [expr { ($left_over + $columns - $column - 1) / ($columns - $column) }]
    set row_pitch [expr { $core_height / $in_column }]

    set target [expr { $region_left + ($column * 2 + 1) * $column_pitch / 2 - $macro_width / 2 }]
    set steps [expr { round(double($target - $stripe_gap_middle) / $stripe_pitch) }]
    set x [expr { $stripe_gap_middle + $steps * $stripe_pitch }]

    for { set row 0 } { $row < $in_column } { incr row } {
      lassign [lindex $region_macros $index] name inst
      set y [expr { $core_bottom + ($row * 2 + 1) * $row_pitch / 2 - $macro_height / 2 }]
      $inst setOrient R0
      $inst setLocation $x $y

      # The pins are 24 nm stubs on M4 along the left edge. Where the macro
      # placer left them off the routing grid, the router reached them with
      # off-track vias, so we shift each macro until one signal pin (and with
      # it every other) sits on an M4 track and an M5 track.
      foreach iterm [$inst getITerms] {
        if { [[$iterm getMTerm] getSigType] eq "SIGNAL" } {
          set pin [$iterm getBBox]
          break
        }
      }
      set pin_x [expr { ([$pin xMin] + [$pin xMax]) / 2 }]
      set pin_y [expr { ([$pin yMin] + [$pin yMax]) / 2 }]
      set shift_x [snap_offset $pin_x $m5_origin $m5_pitch]
      set shift_y [snap_offset $pin_y $m4_origin $m4_pitch]
      $inst setLocation [expr { $x + $shift_x }] [expr { $y + $shift_y }]
      $inst setPlacementStatus LOCKED

      # M5 blockage over the pin edge. With vias straight down onto pins that
      # sit 0.144 um apart, the router left cut and spacing faults on V4 and
      # M5 at every pin, so each pin is reached on M4 from the channel instead.
      set box [$inst getBBox]
      odb::dbObstruction_create $block $m5 \
        [expr { [$box xMin] - [ord::microns_to_dbu 0.6] }] [$box yMin] \
        [expr { [$box xMin] + [ord::microns_to_dbu 0.3] }] [$box yMax]

      puts [format "macro %s at %.3f %.3f R0" $name \
        [ord::dbu_to_microns [expr { $x + $shift_x }]] [ord::dbu_to_microns [expr { $y + $shift_y }]]]
      incr index
    }
  }
}
