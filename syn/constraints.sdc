set clk_period 2083

# PORT BUDGETS
# The top and every unit laid out or timed on its own take the same budgets, and they compose
# across a unit boundary. The sender keeps its flop-to-port paths within the period less
# output_max, the receiver its port-to-flop paths within the period less input_max, and the two add
# up to one period. The split leaves the receiver most of the period, because outputs leave from
# flops. A path from an input port straight to an output port has no budget left, so such a path
# fails the run of its unit and must be registered on one side. At the minimum side the sender
# guarantees input_min at its port, which is exactly what the receiver assumes. input_min is the
# fast-corner clock-to-output of a flop less the hold uncertainty.
set input_max  [expr {0.30 * $clk_period}]
set output_max [expr {$clk_period - $input_max}]
set input_min  [expr {0.01 * $clk_period}]
set output_min [expr {-$input_min}]

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports clk]
# Jitter and the skew of an unbuilt tree margin the setup checks. Jitter cancels at a hold check
# and the layout times the skew of its own tree, so hold keeps a small margin only.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# PORT DELAYS
# Only rst_n and preset_n of the top, and rst_n_in of a synchronizer timed alone, are asynchronous.
# They reach nothing but the sampling flops of bly_reset_sync, so they are cut from timing. In a
# unit the reset port (rst_n, core_rst_n or apb_rst_n) is driven by the last synchronizer flop and
# is timed like data, up to the recovery and removal checks of every clear pin.
switch -exact -- [current_design] {
  bly_venc_top   { set async_ports [get_ports {rst_n preset_n}] }
  bly_reset_sync { set async_ports [get_ports rst_n_in] }
  default        { set async_ports {} }
}

# Port delays count from the clock at one register of the design, so that both ends of a boundary
# see the same clock tree. A unit laid out alone builds a tree of 60 ps to 400 ps depending on its
# size and corner, which on a chip would be one balanced tree, and delays from the ideal edge would
# turn the whole difference into hold repair. Before clock tree synthesis the reference is ideal.
set register_clocks {}
foreach pin [all_registers -clock_pins] { lappend register_clocks [get_full_name $pin] }
set reference [list -reference_pin [get_pins [lindex [lsort $register_clocks] 0]]]

# A module that synthesis keeps apart below a unit has no budgets, because its parent drives and
# takes its ports. syn/sta.tcl sets bly_below_unit for it, and its ports then carry no delays.
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $async_ports]]
if {![info exists bly_below_unit] || !$bly_below_unit} {
  set_input_delay -max $input_max -clock core_clock {*}$reference $data_inputs
  set_input_delay -min $input_min -clock core_clock {*}$reference $data_inputs
  set_output_delay -max $output_max -clock core_clock {*}$reference [all_outputs]
  set_output_delay -min $output_min -clock core_clock {*}$reference [all_outputs]
}

# RESETS
# The asynchronous inputs carry port delays for completeness, and their false path is the only
# timing exception of the block.
if {[llength $async_ports] > 0} {
  set_input_delay -max $input_max -clock core_clock {*}$reference $async_ports
  set_input_delay -min $input_min -clock core_clock {*}$reference $async_ports
  set_false_path -from $async_ports
}
