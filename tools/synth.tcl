# Basswood LLC synthesis

# Collect the options
set top ""
set out_dir ""
set sdc ""
set libs {}
set macro_libs {}
set lists {}
set defines {}
set params {}
set dont_use {}
set blackboxes {}
set keeps {}
set threads 4
set multi {-lib libs -macro_lib macro_libs -list lists -define defines -param params -dont_use dont_use
  -blackbox blackboxes -keep keeps}
set single {-top top -out out_dir -sdc sdc -threads threads}
for {set i 0} {$i < [llength $argv]} {incr i 2} {
  set key [lindex $argv $i]
  set value [lindex $argv [expr {$i + 1}]]
  if {[dict exists $multi $key]} {
    lappend [dict get $multi $key] $value
  } elseif {[dict exists $single $key]} {
    set [dict get $single $key] $value
  } else {
    error "synth.tcl: unknown option $key"
  }
}
foreach {name value} [list -top $top -out $out_dir -sdc $sdc -lib $libs -list $lists] {
  if {$value eq ""} {
    error "synth.tcl: $name is required"
  }
}
file mkdir $out_dir

# Expand a file list, with paths taken from the list's folder
proc read_file_list {list_file} {
  set base [file dirname [file normalize $list_file]]
  set handle [open $list_file]
  set files {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    set path [file join $base $line]
    if {![file exists $path]} {
      error "synth.tcl: $list_file names $line, which is missing"
    }
    lappend files $path
  }
  close $handle
  return $files
}

set sources {}
foreach list_file $lists {
  lappend sources {*}[read_file_list $list_file]
}
puts "synth: $top, [llength $sources] sources, parameters {$params}, defines {$defines}"

# Read the libraries, standard cells first because the first sets the time unit
set_thread_count $threads
foreach lib [concat $libs $macro_libs] {
  read_liberty $lib
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# Keep registers in their written polarity so that equivalence can pair them
set_design_rules -same_polarity

# Read and link the design
set read_options [list -top $top]
foreach define $defines {
  lappend read_options -define $define
}
foreach param $params {
  lappend read_options -parameter $param
}
foreach module $blackboxes {
  lappend read_options -blackbox $module
}

# Keep the listed units whole, with the ports of the RTL and no logic across them, so that each can
# be proved against its RTL alone
if {[llength $keeps] > 0} {
  set_keep_hierarchy -in_place $keeps
}
read_rtl {*}$read_options {*}$sources
link_design $top
read_sdc $sdc

# Build buffer trees for nets that feed four or more register or macro data pins, so that timing
# the netlist does not see a single gate driving every way of a RAM. Aim at 80% of the period,
# because timing the netlist at the constraints came out up to 300 ps behind the layout estimate.
set_layout_estimate -figures {pin_trees 4 aim 0.8}

# Map, keeping the stage files that can guide an equivalence check of the flat netlist
puts "synth: mapping $top"
synthesize -stages $out_dir/stages

# Write the kept units for the equivalence check and the same cells flat for the layout
if {[llength $keeps] > 0} {
  write_netlist $out_dir/units.v
  write_netlist -flat -paths $out_dir/netlist.v
} else {
  write_netlist $out_dir/netlist.v
}

# Report at the constrained period even where the tool freed it
puts "synth: writing reports to $out_dir"
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_worst_slack -max -as_given > $out_dir/wns.rpt
report_tns -max -as_given > $out_dir/tns.rpt
report_checks -path_count 1 -format full -as_given > $out_dir/worst_path.rpt
report_checks -group_path_count 40 -format end -as_given > $out_dir/endpoints.rpt
report_checks -path_count 1 -format full -as_given \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] > $out_dir/worst_internal.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_memories > $out_dir/memories.rpt
puts "synth: $top done"
