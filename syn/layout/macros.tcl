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

# Stack the state and history macros at the right edge beside the data macros
# Each fakeregfile_128x64 has 210 pins 0.144 um apart on one M4 edge, and the router left hundreds
# of violations where the macro placer set them near other macros. Here every pin edge faces the
# open rows between the data macros and the stack.
set regfile_width 8.36
set regfile_height 33.6
set regfile_gap 4.0
set regfiles {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeregfile_128x64"} {
    lappend regfiles $inst
  }
}
set regfiles [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $regfiles]
set stack_x [expr {[$core xMax] / $unit - $regfile_width - 1.0}]
set open_width [expr {$stack_x - ($left + $block_width)}]
if {$open_width < 20.0} {
  error "macros.tcl: only [format %.1f $open_width] um between the data macros and the state macros"
}
set stack_top [expr {$bottom + [llength $regfiles] * ($regfile_height + $regfile_gap)}]
puts "macros.tcl: [llength $regfiles] state and history macros at x [format %.1f $stack_x] from\
  y [format %.1f $bottom] to [format %.1f $stack_top], pins facing [format %.1f $open_width] um of rows"
set index 0
foreach inst $regfiles {
  set y [expr {$bottom + $index * ($regfile_height + $regfile_gap)}]
  place_macro -macro_name [$inst getName] -location [list $stack_x $y] -orientation R0
  $inst setPlacementStatus FIRM
  incr index
}
