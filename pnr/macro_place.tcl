# Register file macros in columns at the core's left and right edges
#
# Every signal pin of fakeregfile_128x64 lies on M4 along its west edge
# (in R0), one pin on every third track. Each macro is placed R0, so that
# edge always faces west, with a channel of MACRO_PIN_CHANNEL um in front
# of it that has no rows: in the right column the channel lies
# between the core and the pins, in the left column between the core edge
# and the pins. Turned so that the pins faced east (MY or R180), the
# router left spacing violations at every pin; see pnr/README.rst. Each
# macro is then moved by less than a track so that its pins lie on the M4
# and M5 tracks. The macros are taken in order of RAM and column, so those
# of one RAM, which share address and control, lie next to each other.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# Gap behind a macro and between the macros of a column
lassign $::env(MACRO_PLACE_HALO) back_gap stack_gap
set channel $::env(MACRO_PIN_CHANNEL)

# Offset and pitch of the M4 tracks (y) and the M5 tracks (x)
proc track_pattern {block layer axis} {
  set grid [$block findTrackGrid [[[$block getDataBase] getTech] findLayer $layer]]
  set dbu [$block getDbUnitsPerMicron]
  set coords [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [expr {[lindex $coords 0] / double($dbu)}] \
    [expr {([lindex $coords 1] - [lindex $coords 0]) / double($dbu)}]]
}
set m4_y [track_pattern $block M4 y]
set m5_x [track_pattern $block M5 x]

proc on_track {value pattern} {
  lassign $pattern offset pitch
  return [expr {$offset + round(($value - $offset) / $pitch) * $pitch}]
}

# Take the part of every row that overlaps a rectangle (database units) out
# of it. A soft placement blockage left the channels of the USB3 adapters
# full of cells, and a hard one is refused over the end caps that tapcell
# puts beside the macros later.
proc cut_rows_across {block lx ly ux uy} {
  foreach row [$block getRows] {
    set box [$row getBBox]
    if {[$box yMax] <= $ly || [$box yMin] >= $uy || [$box xMax] <= $lx || [$box xMin] >= $ux} {
      continue
    }
    set site [$row getSite]
    set name [$row getName]
    set orient [$row getOrient]
    set direction [$row getDirection]
    set sites [$row getSiteCount]
    set spacing [$row getSpacing]
    lassign [$row getOrigin] origin_x origin_y
    odb::dbRow_destroy $row
    set before [expr {($lx - $origin_x) / $spacing}]
    if {$before > 0} {
      odb::dbRow_create $block ${name}_0 $site $origin_x $origin_y $orient $direction $before $spacing
    }
    set first [expr {($ux - $origin_x + $spacing - 1) / $spacing}]
    if {$first < $sites} {
      odb::dbRow_create $block ${name}_1 $site [expr {$origin_x + $first * $spacing}] $origin_y \
        $orient $direction [expr {$sites - $first}] $spacing
    }
  }
}

# RAM, then column: u_store.g_macro.g_col[3].u_macro -> u_store 0003
proc macro_sort_key {name} {
  if {[regexp {^(.*?)[./]g_macro[./]g_col\\?\[(\d+)\\?\]} $name -> ram col]} {
    return [list $ram [format %04d $col]]
  }
  return [list $name 0000]
}

# The macros with their pins on one edge go in the columns, and the macro
# placer then sets any others (the lane buffers' RAMs) between the columns
set macros {}
set others 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin_edge 0
  foreach pattern $::env(MACRO_PIN_EDGE_MASTERS) {
    if {[string match $pattern $master]} {
      set pin_edge 1
    }
  }
  if {$pin_edge} {
    lappend macros [list [macro_sort_key [$inst getName]] $inst]
  } else {
    incr others
  }
}
set macros [lsort -index 0 $macros]
set count [llength $macros]

if {$count > 0} {
  set first [lindex $macros 0 1]
  set width [expr {[[$first getMaster] getWidth] / double($dbu)}]
  set height [expr {[[$first getMaster] getHeight] / double($dbu)}]

  # As many macros per column as the core height takes, as few columns as
  # hold them all, alternately left and right, and each column as full as
  # the next
  set per_column [expr {int(($core_uy - $core_ly + $stack_gap) / ($height + $stack_gap))}]
  if {$per_column < 1} {
    error "macro_place.tcl: a macro of $height um does not fit the core height"
  }
  set columns [expr {($count + $per_column - 1) / $per_column}]
  set per_column [expr {($count + $columns - 1) / $columns}]

  set index 0
  for {set column 0} {$column < $columns} {incr column} {
    set left [expr {$column % 2 == 0}]
    set depth [expr {$column / 2}]
    set here [lrange $macros $index [expr {$index + $per_column - 1}]]
    incr index $per_column
    set stack [expr {[llength $here] * $height + ([llength $here] - 1) * $stack_gap}]
    set y [expr {$core_ly + ($core_uy - $core_ly - $stack) / 2.0}]
    set step [expr {$depth * ($width + $channel + $back_gap)}]
    if {$left} {
      set x [expr {$core_lx + $step + $channel}]
    } else {
      set x [expr {$core_ux - $step - $back_gap - $width}]
    }

    foreach entry $here {
      set inst [lindex $entry 1]
      set name [$inst getName]
      place_macro -macro_name $name -location [list $x $y] -orientation R0 -exact
      foreach iterm [$inst getITerms] {
        if {[$iterm getSigType] eq "SIGNAL"} {
          set box [$iterm getBBox]
          break
        }
      }
      set pin_x [expr {([$box xMin] + [$box xMax]) / 2.0 / $dbu}]
      set pin_y [expr {([$box yMin] + [$box yMax]) / 2.0 / $dbu}]
      set place_x [expr {$x + [on_track $pin_x $m5_x] - $pin_x}]
      set place_y [expr {$y + [on_track $pin_y $m4_y] - $pin_y}]
      $inst setPlacementStatus PLACED
      place_macro -macro_name $name -location [list $place_x $place_y] -orientation R0 -exact
      $inst setPlacementStatus FIRM

      # No M5 over the pins, so that the router reaches each pin on M4 from
      # the channel. Where it stacked vias onto the pins instead, the wires
      # of neighbouring pins met on M5 and at the macro's supply rails.
      set m5 [[[$block getDataBase] getTech] findLayer M5]
      lassign $m5_x offset pitch
      odb::dbObstruction_create $block $m5 [expr {round(($place_x - $pitch / 4) * $dbu)}] \
        [expr {round($place_y * $dbu)}] [expr {round(($place_x + $pitch * 7 / 4) * $dbu)}] \
        [expr {round(($place_y + $height) * $dbu)}]

      # No rows, so no cells, in the channel
      set channel_ly [expr {max($core_ly, $place_y - $stack_gap)}]
      set channel_uy [expr {min($core_uy, $place_y + $height + $stack_gap)}]
      cut_rows_across $block [expr {round(($place_x - $channel) * $dbu)}] \
        [expr {round($channel_ly * $dbu)}] [expr {round($place_x * $dbu)}] [expr {round($channel_uy * $dbu)}]
      set y [expr {$y + $height + $stack_gap}]
    }
  }
}

# Keep the other macros clear of the columns and their channels, with a
# channel more on the left, where their own pins (on their west edge, as
# the register files') would face the back of a column. The macro placer
# reads its fence after this script, and leaves the columns alone since
# they are fixed.
if {$count > 0 && $others > 0} {
  set left_columns [expr {($columns + 1) / 2}]
  set right_columns [expr {$columns / 2}]
  set column_pitch [expr {$width + $channel + $back_gap}]
  set ::env(RTLMP_FENCE_LX) [expr {$core_lx + $left_columns * $column_pitch + $channel}]
  set ::env(RTLMP_FENCE_UX) [expr {$core_ux - $right_columns * $column_pitch}]
  set ::env(RTLMP_FENCE_LY) $core_ly
  set ::env(RTLMP_FENCE_UY) $core_uy
  puts "macro_place.tcl: $count macros in $columns columns, $others left to the macro placer\
    between x $::env(RTLMP_FENCE_LX) and $::env(RTLMP_FENCE_UX) um"
}
