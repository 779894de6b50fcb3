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
foreach macro $macros {
  set height [expr {double([[[lindex $macro 1] getMaster] getHeight]) / $dbu}]
  if {[llength $stack] > 0 && $stack_h + $gap_y + $height > $core_h - $gap_y} {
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
