# Data array macro placement

# Macro and gap sizes in microns
set macro_width 20.33
set macro_height 166.6
set channel 18.0
set back_gap 4.0
set tier_gap 4.0
set bottom_margin 5.0
set pairs_per_tier 8

set block [ord::get_db_block]
set unit [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]

# Find the data macros by row, group and column
set data_macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeram7_2048x39"} {
    continue
  }
  set name [$inst getName]
  set pattern {g_row\\?\[(\d+)\\?\]\.g_group\\?\[(\d+)\\?\]\.g_column\\?\[(\d+)\\?\]}
  if {![regexp $pattern $name -> row group column]} {
    error "macros.tcl: cannot read the row, group and column of $name"
  }
  dict set data_macros $row,$group,$column $inst
}
if {[dict size $data_macros] != 32} {
  error "macros.tcl: found [dict size $data_macros] data macros, expected 32"
}

# Centre the two tiers on the bottom edge of the core
set pair_pitch [expr {2 * $macro_width + $channel + $back_gap}]
set block_width [expr {$pairs_per_tier * $pair_pitch - $back_gap}]
set left [expr {([$core xMin] + [$core xMax]) / (2 * $unit) - $block_width / 2}]
set bottom [expr {[$core yMin] / $unit + $bottom_margin}]
puts "macros.tcl: data macros in [format %.1f $block_width] by\
  [format %.1f [expr {2 * $macro_height + $tier_gap}]] um from ([format %.1f $left], [format %.1f $bottom])"

# Place each row 0 and row 1 macro of a column as a pair whose pins face one channel, where
# the row multiplexer goes. The channel is wide enough for rows with well taps.
dict for {key inst} $data_macros {
  lassign [split $key ,] row group column
  set pair [expr {2 * $group + $column}]
  set tier [expr {$pair / $pairs_per_tier}]
  set x [expr {$left + ($pair % $pairs_per_tier) * $pair_pitch}]
  set y [expr {$bottom + $tier * ($macro_height + $tier_gap)}]
  if {$row == 0} {
    set orientation MY
  } else {
    set x [expr {$x + $macro_width + $channel}]
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
}
