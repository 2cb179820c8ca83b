# Data array macro placement

# Gaps in microns
set channel 18.0
set back_gap 4.0
set stack_gap 4.0
set bottom_margin 5.0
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
if {$ways % 4 != 0} {
  error "macros.tcl: $ways ways do not split into pairs of half ways"
}
set master [[lindex [dict values $data_macros] 0] getMaster]
set macro_width [expr {[$master getWidth] / $unit}]
set macro_height [expr {[$master getHeight] / $unit}]

# Each group takes two pair columns, one per half of the ways. A pair column stacks the columns of
# the group, and each column has a quarter of the ways on each side of the channel.
set half_ways [expr {$ways / 2}]
set side_ways [expr {$ways / 4}]
set pair_columns [expr {2 * $groups}]
set levels [expr {$columns * $side_ways}]
set pair_pitch [expr {2 * $macro_width + $channel + $back_gap}]
set level_pitch [expr {$macro_height + $stack_gap}]
set array_width [expr {$pair_columns * $pair_pitch - $back_gap}]
set array_height [expr {$levels * $level_pitch - $stack_gap}]
set left [expr {([$core xMin] + [$core xMax]) / (2 * $unit) - $array_width / 2}]
set bottom [expr {[$core yMin] / $unit + $bottom_margin}]
if {$left < [$core xMin] / $unit || $bottom + $array_height > [$core yMax] / $unit} {
  error "macros.tcl: the data array of [format %.1f $array_width] by\
    [format %.1f $array_height] um does not fit the core"
}
puts "macros.tcl: $ways ways x $groups groups x $columns columns of [$master getName] in\
  $pair_columns pair columns of $levels levels, [format %.1f $array_width] by\
  [format %.1f $array_height] um from ([format %.1f $left], [format %.1f $bottom])"

# Place each macro with its pins facing the channel of its pair column, where the way select of
# those bits goes. The channel is wide enough for rows with well taps.
dict for {key inst} $data_macros {
  lassign [split $key ,] way group column
  set half [expr {$way / $half_ways}]
  set side [expr {($way % $half_ways) / $side_ways}]
  set level [expr {$column * $side_ways + $way % $side_ways}]
  set x [expr {$left + (2 * $group + $half) * $pair_pitch}]
  set y [expr {$bottom + $level * $level_pitch}]
  if {$side == 0} {
    set orientation MY
  } else {
    set x [expr {$x + $macro_width + $channel}]
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
}
