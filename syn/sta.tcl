# Timing of the synthesized netlist at the slow corner: sta syn/sta.tcl
# Environment: BLY_TOP, BLY_OUT (the folder written by syn/synth.tcl).
set root [file normalize [file join [file dirname [info script]] ..]]
set top [expr {[info exists ::env(BLY_TOP)] ? $::env(BLY_TOP) : "bly_venc_top"}]
set out [expr {[info exists ::env(BLY_OUT)] ? $::env(BLY_OUT) : [file join $root build synth]}]

set handle [open [file join $out libraries.txt]]
foreach lib [split [string trim [read $handle]] "\n"] { read_liberty $lib }
close $handle
read_verilog [file join $out $top.v]
link_design $top
read_sdc [file join $root syn constraints.sdc]

# Resets are not buffered before placement, so only data pins are timed here.
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -group_path_count 3
report_wns
report_tns
