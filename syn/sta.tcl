# Timing of one synthesized netlist at both corners: sta -exit syn/sta.tcl
# Environment: BLY_TOP, BLY_OUT (the folder written by syn/synth.tcl), BLY_BELOW_UNIT (1 for a
# module below a unit of the top). Exits with 1 when a worst slack is negative or cannot be taken.
set root [file normalize [file join [file dirname [info script]] ..]]
set top [expr {[info exists ::env(BLY_TOP)] ? $::env(BLY_TOP) : "bly_venc_top"}]
set out [expr {[info exists ::env(BLY_OUT)] ? $::env(BLY_OUT) : [file join $root build synth]}]
set below_unit [expr {[info exists ::env(BLY_BELOW_UNIT)] && $::env(BLY_BELOW_UNIT) == 1}]
set platform_lib [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]

# LIBRARIES
# Synthesis lists the slow-corner cell libraries it mapped to. The fast corner takes the platform's
# libraries of the same names, and the macros have one library for both, as in the layout flow.
define_corners WC BC
set handle [open [file join $out libraries.txt]]
foreach lib [split [string trim [read $handle]] "\n"] {
  set name [file tail $lib]
  if {[string match fake* $name]} {
    read_liberty -corner WC $lib
    read_liberty -corner BC $lib
    continue
  }
  read_liberty -corner WC $lib
  set fast [glob -nocomplain [file join $platform_lib [string map {_SS_ _FF_} [file rootname $name]].lib*]]
  if {[llength $fast] != 1} { error "no single fast-corner library for $name" }
  read_liberty -corner BC [lindex $fast 0]
}
close $handle

# NETLISTS
# The netlists that the synthesis of the top kept as black boxes are linked under it.
set handle [open [file join $out $top.boxes.txt]]
foreach box [split [string trim [read $handle]] "\n"] { read_verilog [file join $out $box.v] }
close $handle
read_verilog [file join $out $top.v]
link_design $top
# Below a unit the parent drives and takes every port, so the constraints give the ports no delay
# and only the paths between registers of this netlist are timed here.
set bly_below_unit $below_unit
read_sdc [file join $root syn constraints.sdc]

proc leaf_pins {net kind} {
  set pins {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {([$pin is_leaf] || [$pin is_top_level_port]) && [$pin is_$kind]} { lappend pins $pin }
  }
  $iterator finish
  return $pins
}

# RESET TREES
# The synchronized resets (core_rst_n, apb_rst_n) reach every clear pin of the design, and before
# placement they are single unbuffered nets. Each is given the delay and slew of the buffer tree
# that the layout builds, as a budget from its driver (the last synchronizer flop, or the port in
# a unit run) to every load, and the driver sees the input of one BUFx12f, the root of that tree.
# The budgets fit a tree across the full-size die, and within one period the slow corner still
# leaves about 1,200 ps after the tree, the recovery time and the uncertainty. The recovery and
# removal checks of every clear pin are timed against them. In a unit run the input delay of the
# port already stands for the synchronizer and the tree outside the unit, so the run is
# pessimistic by that part of the budget. Below a unit the reset port has no delay, and the unit
# that links the module times its clear pins.
set tree_budget {
  WC {max_delay 625 min_delay 104 max_slew 80 min_slew 20}
  BC {max_delay 312 min_delay 52 max_slew 40 min_slew 10}
}
# The gates of the synchronizer itself sit next to its flop and take no part of the tree.
set root_load 2.2
set reset_nets {}
foreach cell [get_cells -quiet * -filter "ref_name == bly_reset_sync"] {
  set name [get_full_name $cell]
  lappend reset_nets [list [get_nets -of_objects [get_pins $name/rst_n_out]] $name/]
}
if {!$below_unit && $top ne "bly_venc_top" && $top ne "bly_reset_sync"} {
  foreach port [get_ports -quiet {rst_n core_rst_n apb_rst_n}] {
    lappend reset_nets [list [get_nets [get_name $port]] ""]
  }
}
set sta_recovery_removal_checks_enabled 1
foreach entry $reset_nets {
  lassign $entry net local
  set driver [leaf_pins $net driver]
  set loads {}
  foreach pin [leaf_pins $net load] {
    if {$local eq "" || [string first $local [get_full_name $pin]] != 0} { lappend loads $pin }
  }
  if {[llength $driver] != 1 || [llength $loads] == 0} {
    error "reset net [get_full_name $net] has no single driver or no load"
  }
  set_load -subtract_pin_load $root_load $net
  foreach {corner budget} $tree_budget {
    dict with budget {
      set_assigned_delay -net -scene $corner -max -from $driver -to $loads $max_delay
      set_assigned_delay -net -scene $corner -min -from $driver -to $loads $min_delay
      set_assigned_transition -scene $corner -max $max_slew $loads
      set_assigned_transition -scene $corner -min $min_slew $loads
    }
  }
  puts "reset tree [get_full_name $net]: [llength $loads] loads"
}

# MACRO HOLD
# The platform's RAM macros ask for a flat 50 ps of hold on every input, which only the delay
# buffers of the layout's hold repair can give, and make pnr signs those checks off. Before
# placement they are reported and then cut from the hold checks, because no RTL change meets them.
set macro_inputs {}
foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[$pin port_name] ne "clk"} { lappend macro_inputs $pin }
  }
}
if {[llength $macro_inputs] > 0} {
  report_checks -scene BC -path_delay min -to $macro_inputs -group_path_count 3
  set paths [find_timing_paths -scenes BC -path_delay min -to $macro_inputs -sort_by_slack]
  if {[llength $paths] > 0} {
    puts [format "macro input hold before repair: worst %.1f ps over %d inputs" \
      [sta::time_sta_ui [[lindex $paths 0] slack]] [llength $macro_inputs]]
  }
  set_false_path -hold -to $macro_inputs
}

# REPORTS
report_checks -scene WC -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew}
report_checks -scene BC -path_delay min -group_path_count 3
report_checks -scene WC -path_delay max -path_group asynchronous -fields {fanout cap slew}
report_checks -scene BC -path_delay min -path_group asynchronous -fields {fanout cap slew}
report_tns
report_check_types -recovery -removal -violators

# A search frees the paths of the one before, so each figure is taken before the next search.
proc worst_path {value args} {
  set paths [find_timing_paths {*}$args -sort_by_slack]
  if {[llength $paths] == 0} { return "" }
  return [sta::time_sta_ui [[lindex $paths 0] $value]]
}

# PATHS THROUGH LINKED NETLISTS
# A path through a black box is timed whole here, from the registers of this module or its ports.
# The worst of them is reported for every module linked below this one. The top links every
# netlist, and its own report already holds the paths between units, so it leaves this out.
set handle [open [file join $out $top.boxes.txt]]
set linked [split [string trim [read $handle]] "\n"]
close $handle
if {$top eq "bly_venc_top"} { set linked {} }
foreach box $linked {
  set pins {}
  foreach cell [get_cells -quiet -hierarchical -filter "ref_name == $box" *] {
    set pins [concat $pins [get_pins [get_full_name $cell]/*]]
  }
  if {[llength $pins] == 0} { error "no instance of linked module $box" }
  foreach {corner check} {WC max BC min} {
    set slack [worst_path slack -scenes $corner -path_delay $check -through $pins]
    if {$slack eq ""} {
      puts "worst slack $check $corner through $box: no constrained path"
      continue
    }
    report_checks -scene $corner -path_delay $check -through $pins -fields {fanout cap slew}
    puts [format "worst slack %s %s through %s: %.1f" $check $corner $box $slack]
  }
}

# PORT PATHS
# Below a unit the port paths have no budget of their own, so their delays are reported without
# a verdict. The first parent in which both ends are registers, or the unit with its budgets,
# times them with every driver and load in place.
if {!$below_unit} {
  puts "port paths: unit budgets"
} else {
  puts "port paths: left to the parent"
  set inputs [delete_from_list [all_inputs] [get_ports clk]]
  set kinds [list "input to output" $inputs [all_outputs] \
    "input to register" $inputs [all_registers -data_pins] \
    "register to output" [all_registers -clock_pins] [all_outputs]]
  foreach {kind from to} $kinds {
    if {[llength $from] == 0 || [llength $to] == 0} {
      puts "port paths $kind: none"
      continue
    }
    report_checks -scene WC -path_delay max -unconstrained -from $from -to $to
    set figures {}
    foreach {corner check} {WC max BC min} {
      set arrival [worst_path data_arrival_time -scenes $corner -path_delay $check -unconstrained \
        -from $from -to $to]
      lappend figures [expr {$arrival eq "" ? "none" : [format "%.1f ps" $arrival]}]
    }
    puts "port paths $kind: longest [lindex $figures 0] WC, shortest [lindex $figures 1] BC,\
      no verdict"
  }
}

# VERDICT
# A corner or check with no constrained path gives no figure, and that fails as a miss does. Below
# a unit a netlist may have no path between its own registers, and then only its parents time it.
set met 1
set found 0
foreach corner {WC BC} {
  foreach check {max min} {
    set slack [sta::worst_slack -scene $corner -$check]
    if {![string is double -strict $slack] || abs($slack) >= 1e29} {
      puts "worst slack $check $corner not found"
      if {!$below_unit} { set met 0 }
      continue
    }
    incr found
    puts [format "worst slack %s %s %.1f" $check $corner $slack]
    if {$slack < 0} { set met 0 }
  }
}
if {$found > 0} {
  puts [format "worst slack max %.1f" [sta::worst_slack -max]]
} else {
  puts "worst slack max none"
}
if {!$met} {
  puts "timing missed"
  exit 1
}
if {!$below_unit} {
  puts "timing met at both corners"
} elseif {$found > 0} {
  puts "internal paths met at both corners, port paths left to the parent"
} else {
  puts "no internal path, port paths left to the parent"
}
