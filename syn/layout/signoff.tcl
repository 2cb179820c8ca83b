# Layout sign-off figures

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set paths [open $::env(REPORTS_DIR)/6_signoff_paths.rpt w]

# Count signal nets with and without wires
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"

# Check the routed layout with fill cells in place
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt
set handle [open $::env(REPORTS_DIR)/6_drc.rpt]
set violations [regexp -all -line {^\s*violation type:} [read $handle]]
close $handle
puts $report "drc violations $violations"

# List ports that lack a minimum or maximum delay
with_output_to_variable missing {check_setup -verbose -no_input_delay -no_output_delay}
set missing [string trim $missing]

# Find the ports without a separate minimum or maximum delay in the constraints as written
write_sdc $::env(REPORTS_DIR)/6_signoff.sdc
set handle [open $::env(REPORTS_DIR)/6_signoff.sdc]
set delays [dict create]
set unreferenced 0
foreach line [split [read $handle] \n] {
  if {[regexp {^set_(input|output)_delay .*\[get_ports (?:\{(.+)\}|(\S+))\]$} $line -> direction braced bare]} {
    set port "$braced$bare"
    if {![string match "* -reference_pin *" $line]} {
      incr unreferenced
    }
    set limits [regexp -all -inline -- {-min|-max} $line]
    if {$limits eq {}} {
      set limits {-min -max}
    }
    foreach limit $limits {
      dict set delays "$direction $port" $limit 1
    }
  }
}
close $handle
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  set direction [expr {[get_property $port direction] eq "output" ? "output" : "input"}]
  foreach limit {-min -max} {
    if {![dict exists $delays "$direction $name" $limit]} {
      append missing "\n$direction $name has no $limit delay"
    }
  }
}
set missing [string trim $missing]
puts $report "port delays [expr {$missing eq {} ? {complete} : {incomplete}}]"
puts $report "port delays without reference pin $unreferenced"
if {$missing ne {}} {
  puts $paths "Ports without delays\n$missing\n"
}

# Worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    with_output_to_variable text {
      report_checks -path_delay $delay -corner $corner -group_path_count 1 \
        -format full_clock_expanded -fields {slew cap fanout} -digits 1
    }
    if {![regexp -line {^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} $text -> slack]} {
      set slack none
    }
    puts $report "$check $corner slack $slack"
    puts $paths "Worst $check path, corner $corner\n$text\n"
  }

  # Read the uncertainty that the worst hold path carries
  if {![regexp -line {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+clock uncertainty$} $text -> uncertainty]} {
    set uncertainty none
  }
  puts $report "hold uncertainty $corner $uncertainty"

  # Read the earliest and latest rising clock arrival at the register clock pins
  with_output_to_variable text {report_clock_latency -corner $corner -digits 1}
  if {![regexp {rise -> rise.*?\n\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency\n} $text -> earliest latest]} {
    set earliest none
    set latest none
  }
  puts $report "clock latency $corner $earliest $latest"
  puts $paths "Clock latency, corner $corner\n$text\n"
}

close $paths
close $report
