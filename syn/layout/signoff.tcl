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
# The count comes from the markers that the check stores, because its report file is empty both
# when the layout is clean and when nothing was written. make pnr-report checks the file against it.
drt::check_drc -output_file $::env(REPORTS_DIR)/6_drc.rpt -marker_name signoff_drc
set category [[ord::get_db_block] findMarkerCategory signoff_drc]
if {$category eq "NULL"} {
  set violations none
} else {
  set violations [$category getMarkerCount]
}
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

# Count endpoints that no check times
# The timer prints nothing when there are none. Any other mention of them is not a count of zero.
with_output_to_variable text {check_setup -verbose -unconstrained_endpoints}
set text [string trim $text]
set pattern {^Warning: There (?:is|are) ([0-9]+) unconstrained endpoints?\.$}
if {![regexp -line $pattern $text -> unconstrained]} {
  set unconstrained [expr {[string match -nocase "*unconstrained*" $text] ? "none" : 0}]
}
puts $report "unconstrained endpoints $unconstrained"
if {$text ne {}} {
  puts $paths "Unconstrained endpoints\n$text\n"
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # Report the worst path over every path group, with the timer's verdict
    with_output_to_variable text {
      report_checks -path_delay $delay -corner $corner -group_path_count 1 -sort_by_slack \
        -format full_clock_expanded -fields {slew cap fanout} -digits 3
    }
    if {![regexp -line {^\s*(-?[0-9]+\.[0-9]+)\s+slack \((MET|VIOLATED)\)$} $text -> slack verdict]} {
      set slack none
      set verdict none
    }
    puts $report "$check $corner slack $slack $verdict"
    puts $paths "Worst $check path of each path group, corner $corner\n$text\n"
    set path_text($check) $text

    # Cross-check with the worst slack of the corner
    # With no timed path the timer returns a huge slack, which is written as none.
    set worst [worst_slack -$delay -corner $corner]
    if {abs($worst) < 1e20} {
      set worst [format %.3f $worst]
    } else {
      set worst none
    }
    puts $report "$check $corner worst slack $worst"
  }

  # Check that the worst hold path was timed on the propagated clock tree
  # The expanded report lists the tree's pins and prints no propagated line, so the capture
  # clock's own setting is read as well as the absence of an ideal network delay.
  set mode none
  set hold_path [lindex [find_timing_paths -path_delay min -corner $corner -group_path_count 1 \
    -sort_by_slack] 0]
  if {$hold_path ne {}
      && ![catch {get_property [get_property $hold_path endpoint_clock] is_propagated} propagated]} {
    set ideal [string match "*clock network delay (ideal)*" $path_text(hold)]
    set mode [expr {$propagated && !$ideal ? "propagated" : "ideal"}]
  }
  puts $report "hold clock $corner $mode"

  # Read the uncertainty that the worst hold path carries
  if {![regexp -line {^\s*(-?[0-9]+\.[0-9]+)\s+-?[0-9]+\.[0-9]+\s+clock uncertainty$} $path_text(hold) \
        -> uncertainty]} {
    set uncertainty none
  }
  puts $report "hold uncertainty $corner $uncertainty"

  # Read the earliest and latest rising clock arrival at the register and macro clock pins
  with_output_to_variable text {report_clock_latency -corner $corner -digits 1}
  if {![regexp {rise -> rise.*?\n\s*(-?[0-9]+\.[0-9]+)\s+(-?[0-9]+\.[0-9]+) latency\n} $text \
        -> earliest latest]} {
    set earliest none
    set latest none
  }
  puts $report "clock latency $corner $earliest $latest"
  puts $paths "Clock latency, corner $corner\n$text\n"
}

close $paths
close $report
