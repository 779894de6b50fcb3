# =============================================================================
# macro_place.tcl : SRAM columns with pins facing cell channels
# =============================================================================

# The fakeram macros carry every pin, the clock included, on one long edge.
# Side by side, that edge faces the next macro across a blocked 4 um gap, and
# the clock buffer that should sit at the pin lands tens of micrometres away.
# The macros are therefore stacked in columns from the left core edge. The
# first column is mirrored, then columns go in back-to-back pairs, so that
# every pin edge faces a channel of standard cells.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]

set halo_x [lindex $::env(MACRO_PLACE_HALO) 0]
set halo_y [lindex $::env(MACRO_PLACE_HALO) 1]

# -----------------------------------------------------------------------------
# Macros and grid
# -----------------------------------------------------------------------------

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

# With MACRO_STACK_BY_SLICE set, the macros that hold the same bits of every
# bank are stacked together, one slice per pair of columns around a channel,
# and the largest array comes first. The bank select of a slice's read data
# is then placed beside its own macros, and only the selected bits cross the
# die. Without it, every bank's read data meets in the middle of the die.
# Each array starts a column, and the largest one does at each slice.
set by_slice [expr {[info exists ::env(MACRO_STACK_BY_SLICE)] &&
                    [string is true -strict $::env(MACRO_STACK_BY_SLICE)]}]
if {$by_slice} {
  set counts [dict create]
  set keyed  {}
  foreach macro $macros {
    set name [lindex $macro 0]
    if {[regexp {^(.*)g_bank\\?\[([0-9]+)\\?\](.*)g_col\\?\[([0-9]+)\\?\]} $name -> array bank - slice]} {
      dict incr counts $array
      lappend keyed [list $array $slice $bank $name [lindex $macro 1]]
    } else {
      dict incr counts $name
      lappend keyed [list $name 0 0 $name [lindex $macro 1]]
    }
  }
  set macros {}
  foreach entry [lsort -command {apply {{a b} {
    upvar 1 counts counts
    set count_a [dict get $counts [lindex $a 0]]
    set count_b [dict get $counts [lindex $b 0]]
    if {$count_a != $count_b} { return [expr {$count_b - $count_a}] }
    if {[lindex $a 0] ne [lindex $b 0]} { return [string compare [lindex $a 0] [lindex $b 0]] }
    if {[lindex $a 1] != [lindex $b 1]} { return [expr {[lindex $a 1] - [lindex $b 1]}] }
    return [expr {[lindex $a 2] - [lindex $b 2]}]
  }}} $keyed] {
    lappend macros [list [lindex $entry 3] [lindex $entry 4] [lindex $entry 0] [lindex $entry 1]]
  }
}

set master [[lindex $macros 0 1] getMaster]
set width  [expr {double([$master getWidth]) / $dbu}]
foreach macro $macros {
  if {[[[lindex $macro 1] getMaster] getWidth] != [$master getWidth]} {
    puts "macro_place: macros of more than one width, left to the macro placer"
    return
  }
}

set row     [lindex [$block getRows] 0]
set site_x  [expr {double([[$row getSite] getWidth]) / $dbu}]
set site_y  [expr {double([[$row getSite] getHeight]) / $dbu}]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_w  [expr {double([$core dx]) / $dbu}]
set core_h  [expr {double([$core dy]) / $dbu}]

proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

# -----------------------------------------------------------------------------
# Column plan
# -----------------------------------------------------------------------------

set gap_x [expr {2 * $halo_x}]
set gap_y [expr {2 * $halo_y}]

set stacks  {}
set stack   {}
set stack_h 0.0
set last    {}
foreach macro $macros {
  set height [expr {double([[[lindex $macro 1] getMaster] getHeight]) / $dbu}]
  set full   [expr {$stack_h + $gap_y + $height > $core_h - $gap_y}]
  set next   0
  if {$by_slice} {
    lassign $macro - - array slice
    if {[llength $last] > 0} {
      set next [expr {$array ne [lindex $last 0] ||
                      ($array eq [lindex $macros 0 2] && $slice != [lindex $last 1])}]
    }
    set last [list $array $slice]
  }
  if {[llength $stack] > 0 && ($full || $next)} {
    lappend stacks [list $stack_h $stack]
    set stack   {}
    set stack_h 0.0
  }
  if {[llength $stack] > 0} {
    set stack_h [expr {$stack_h + $gap_y}]
  }
  lappend stack [list [lindex $macro 0] $stack_h]
  set stack_h [expr {$stack_h + $height}]
}
lappend stacks [list $stack_h $stack]
set columns [llength $stacks]

# Columns 1, 3, 5 and on each follow a channel, and the core right of the last
# column is the last channel, so channels are shared out equally.
set channels [expr {$columns / 2 + 1}]
set pairs    [expr {($columns - 1) / 2}]
set fixed    [expr {$columns * $width + $pairs * $gap_x + 2 * $halo_x}]
set channel  [expr {($core_w - $fixed) / $channels}]

if {$channel < 20} {
  puts "macro_place: [llength $macros] macros leave [format %.1f $channel] um channels, left to the macro placer"
  return
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------

set x [expr {$core_lx + $halo_x}]

for {set column 0} {$column < $columns} {incr column} {
  if {$column > 0} {
    set x [expr {$x + $width + (($column % 2) ? $channel : $gap_x)}]
  }
  set orient [expr {($column % 2) ? "R0" : "MY"}]
  lassign [lindex $stacks $column] stack_h stack
  set y_base [expr {$core_ly + ($core_h - $stack_h) / 2}]

  foreach entry $stack {
    lassign $entry name offset
    place_macro -macro_name $name \
      -location [list [snap $x $core_lx $site_x] [snap [expr {$y_base + $offset}] $core_ly $site_y]] \
      -orientation $orient
  }
}

puts "macro_place: [llength $macros] macros in $columns columns, channels of [format %.1f $channel] um"
