# Stage paths of a synthesized netlist

# Collect the options
set netlist ""
set top ""
set sdc ""
set stages ""
set unit ""
set libs {}
for {set i 0} {$i < [llength $argv]} {incr i 2} {
  set key [lindex $argv $i]
  set value [lindex $argv [expr {$i + 1}]]
  switch -- $key {
    -netlist {set netlist $value}
    -top {set top $value}
    -sdc {set sdc $value}
    -stages {set stages $value}
    -unit {set unit $value}
    -lib {lappend libs $value}
    default {error "synth_paths.tcl: unknown option $key"}
  }
}
foreach {name value} [list -netlist $netlist -top $top -sdc $sdc -stages $stages -unit $unit] {
  if {$value eq ""} {
    error "synth_paths.tcl: $name is required"
  }
}

# Time the netlist as written
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

# Report the worst path of each stage of this unit
set handle [open $stages]
set count 0
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  lassign $line line_unit label from to
  if {$line_unit ne $unit} {
    continue
  }
  set options {}
  if {$from ne "*"} {
    set start_pins [get_pins -quiet -hierarchical "$from/CLK"]
    if {[llength $start_pins] == 0} {
      error "synth_paths.tcl: $label: no register matches $from"
    }
    lappend options -from $start_pins
  }
  if {$to ne "*"} {
    set end_pins [get_pins -quiet -hierarchical "$to/D"]
    if {[llength $end_pins] == 0} {
      error "synth_paths.tcl: $label: no register matches $to"
    }
    lappend options -to $end_pins
  }
  puts "stage $label: from $from to $to"
  report_checks -path_count 1 -format full -as_given {*}$options
  incr count
}
close $handle
if {$count == 0} {
  error "synth_paths.tcl: the stage file has no line for $unit"
}
puts "stages: $count reported for $unit"
