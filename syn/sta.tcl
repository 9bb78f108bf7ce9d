# Timing of one synthesized netlist at the slow corner: sta -exit syn/sta.tcl
# Environment: BLY_TOP, BLY_OUT (the folder written by syn/synth.tcl).
set root [file normalize [file join [file dirname [info script]] ..]]
set top [expr {[info exists ::env(BLY_TOP)] ? $::env(BLY_TOP) : "bly_venc_top"}]
set out [expr {[info exists ::env(BLY_OUT)] ? $::env(BLY_OUT) : [file join $root build synth]}]

set handle [open [file join $out libraries.txt]]
foreach lib [split [string trim [read $handle]] "\n"] { read_liberty $lib }
close $handle
# The netlists that the synthesis of the top kept as black boxes are linked under it.
set handle [open [file join $out $top.boxes.txt]]
foreach box [split [string trim [read $handle]] "\n"] { read_verilog [file join $out $box.v] }
close $handle
read_verilog [file join $out $top.v]
link_design $top
read_sdc [file join $root syn constraints.sdc]

# Resets are not buffered before placement, so their recovery and removal checks are left to the
# layout flow and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout cap slew}
report_checks -path_delay min -group_path_count 3
report_tns
report_worst_slack -max
