# Data array macro placement

# Gaps and the least height of the band between the halves, in microns
set channel 18.0
set back_gap 4.0
set stack_gap 4.0
set edge_margin 5.0
set band_height 140.0
set expected_macros 384

set block [ord::get_db_block]
set unit [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]

# Find the data macros by way, group and column
set data_macros {}
set masters {}
set rows {}
set pattern {u_data\.g_way\\?\[(\d+)\\?\]\.u_ram\.g_macro\.u_asap7\.g_row\\?\[(\d+)\\?\]\.g_group\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![string match u_data.* $name]} {
    continue
  }
  if {![regexp $pattern $name -> way row group column]} {
    error "macros.tcl: cannot read the way, row, group and column of $name"
  }
  dict set data_macros $way,$group,$column $inst
  dict set masters [[$inst getMaster] getName] 1
  dict set rows $row 1
}
if {[dict size $data_macros] != $expected_macros} {
  error "macros.tcl: found [dict size $data_macros] data macros, expected $expected_macros"
}
if {[dict size $masters] != 1 || [dict size $rows] != 1} {
  error "macros.tcl: expected one macro kind and one row per way, found\
    [dict keys $masters] and rows [dict keys $rows]"
}

# Count ways, groups and columns, and read the macro size
set ways 0
set groups 0
set columns 0
dict for {key inst} $data_macros {
  lassign [split $key ,] way group column
  set ways [expr {max($ways, $way + 1)}]
  set groups [expr {max($groups, $group + 1)}]
  set columns [expr {max($columns, $column + 1)}]
}
if {$ways % 8 != 0} {
  error "macros.tcl: $ways ways do not split into halves of facing pairs"
}
set master [[lindex [dict values $data_macros] 0] getMaster]
set macro_width [expr {[$master getWidth] / $unit}]
set macro_height [expr {[$master getHeight] / $unit}]

# The lower half of the ways goes in the bottom half of the core and the upper half in the top one,
# with the rest of the slice in the band between them, so that no macro lies far from it. In each half a group takes two pair columns of four ways, two on each side
# of the channel, and every column of the group takes two levels. Level 0 lies next to the band.
set half_ways [expr {$ways / 2}]
set column_ways [expr {$ways / 4}]
set side_ways [expr {$ways / 8}]
set pair_columns [expr {2 * $groups}]
set levels [expr {$columns * $side_ways}]
set pair_pitch [expr {2 * $macro_width + $channel + $back_gap}]
set level_pitch [expr {$macro_height + $stack_gap}]
set half_width [expr {$pair_columns * $pair_pitch - $back_gap}]
set half_height [expr {$levels * $level_pitch - $stack_gap}]
set left [expr {([$core xMin] + [$core xMax]) / (2 * $unit) - $half_width / 2}]
set bottom [expr {[$core yMin] / $unit + $edge_margin}]
set top [expr {[$core yMax] / $unit - $edge_margin - $half_height}]
if {$left < [$core xMin] / $unit || $top - $bottom - $half_height < $band_height} {
  error "macros.tcl: two halves of [format %.1f $half_width] by [format %.1f $half_height] um\
    leave no band of $band_height um in the core"
}
puts "macros.tcl: $ways ways x $groups groups x $columns columns of [$master getName] in two\
  halves of $pair_columns pair columns by $levels levels, [format %.1f $half_width] by\
  [format %.1f $half_height] um, at y = [format %.1f $bottom] and [format %.1f $top],\
  band from [format %.1f [expr {$bottom + $half_height}]] to [format %.1f $top]"

# Place each macro with its pins facing the channel of its pair column, where the way select of
# those bits goes. The channel is wide enough for rows with well taps.
dict for {key inst} $data_macros {
  lassign [split $key ,] way group column
  set half [expr {$way / $half_ways}]
  set quarter [expr {($way % $half_ways) / $column_ways}]
  set side [expr {($way % $column_ways) / $side_ways}]
  set level [expr {$column * $side_ways + $way % $side_ways}]
  set x [expr {$left + (2 * $group + $quarter) * $pair_pitch}]
  if {$half == 0} {
    set y [expr {$bottom + ($levels - 1 - $level) * $level_pitch}]
  } else {
    set y [expr {$top + $level * $level_pitch}]
  }
  if {$side == 0} {
    set orientation MY
  } else {
    set x [expr {$x + $macro_width + $channel}]
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
}
