# Basswood LLC timing constraints

# Clock, 450 MHz (ASAP7 works in picoseconds)
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty, setup for period jitter and the variation of the tree
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold keeps 5% of the clock tree's insertion delay, for the variation of the tree that the timer
# does not model. The tree reaches its last sinks about 1,100 ps after the port at the slow corner and
# 630 ps at the fast one, and the layout times both corners from one reading of these constraints,
# so both take the slow corner's 55 ps. The layout report fails where a corner's uncertainty is under
# 5% of its latest clock arrival.
set_clock_uncertainty -hold 55 [get_clocks clk]

# Pick the reference register of the port delays
# The neighbouring blocks register both ends of every port on the same clock tree, so the port
# delays count from the clock as it reaches this block's boundary registers, at whatever corner is
# timed. The reference is the first register by name that drives an output port, directly or
# through up to three single-input cells, because a register without such a load can be removed as
# dead logic in the layout, which drops the reference from every port delay.
set registers [dict create]
foreach cell [all_registers -cells] {
  if {![string match fake* [get_property $cell ref_name]]} {
    dict set registers [get_full_name $cell] 1
  }
}
set boundary_registers {}
foreach port [all_outputs] {
  set net [get_nets -quiet -of_objects $port]
  for {set level 0} {$level < 4 && $net ne ""} {incr level} {
    set driver [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[llength $driver] != 1} {
      break
    }
    set cell [get_cells -of_objects $driver]
    if {[dict exists $registers [get_full_name $cell]]} {
      lappend boundary_registers [get_full_name $cell]
      break
    }
    set inputs [get_pins -of_objects $cell -filter "direction == input"]
    if {[llength $inputs] != 1} {
      break
    }
    set net [get_nets -quiet -of_objects $inputs]
  }
}
if {[llength $boundary_registers] > 0} {
  set reference_register [lindex [lsort -unique $boundary_registers] 0]
} elseif {[dict size $registers] > 0} {
  # Synthesis reads the design before mapping, where operators drive the outputs, and times the
  # reference pin as the clock itself, so any register serves there
  set reference_register [lindex [lsort [dict keys $registers]] 0]
} else {
  error "bw_llc.sdc: no register for the port delays to count from"
}
set reference_pin [get_pins -of_objects [get_cells $reference_register] -filter "is_clock"]
if {[llength $reference_pin] != 1} {
  error "bw_llc.sdc: $reference_register has no single clock pin"
}
puts "bw_llc.sdc: port delays count from the clock at [get_full_name $reference_pin]\
  ([llength [lsort -unique $boundary_registers]] boundary registers)"

# Port budgets: the neighbouring blocks register both ends
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_min -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference_pin [all_outputs]

# Leave power-good untimed into its synchronizer
# way_power_ack comes from the integration's switch chain, which clk does not time, and only the
# first synchronizer flop reads it. The port keeps its input delays, so that every port has both
# limits. way_power_req is a register output and takes the output delays above. Units without the
# port skip the exception.
set power_good_ports [get_ports -quiet way_power_ack*]
if {[llength $power_good_ports] > 0} {
  # Asynchronous input, sampled by the first flop of the two-flop synchronizer only
  set_false_path -from $power_good_ports
}

# Reset is synchronous. rst_n feeds one register at the block's edge, and the registered copies that
# reset the units are timed like data. The fan-out limit also gives their nets buffer trees.
set_max_fanout 32 [current_design]

# Limit every net to the cell library's slew
# Without a limit, synthesis leaves nets of some 30 gate loads on a single INVx1 for the layout to
# repair, and the flat top's timing then moves by hundreds of picoseconds with unrelated changes.
# The limit is the library's own default, so the layout's repair works to the same figure.
set_max_transition 320 [current_design]
