# Full-width synthesis of one module for make synth: yosys -c syn/synth.tcl
# Environment: BLY_TOP (module), BLY_BOXES (modules already synthesized, kept as black boxes),
# BLY_LIST (file list), BLY_MAX_WIDTH, BLY_OUT (output folder), BLY_GENERIC_ABC (0 skips the generic
# abc pass of synth).
yosys -import

set root [file normalize [file join [file dirname [info script]] ..]]
proc setting {name default} {
  if {[info exists ::env($name)]} { return $::env($name) }
  return $default
}
set list_file [setting BLY_LIST [file join $root rtl bly_venc.f]]
set top [setting BLY_TOP bly_venc_top]
set boxes [setting BLY_BOXES ""]
set max_width [setting BLY_MAX_WIDTH 3840]
set out [file normalize [setting BLY_OUT [file join $root build synth]]]
set platform [file join $::env(FLOW_HOME) platforms asap7]
file mkdir $out

# SOURCES
set handle [open $list_file]
set files {}
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {[regexp {\.sv$} $line] && ![regexp {/model/|_checker\.sv$} $line]} {
    lappend files [file join $root $line]
  }
}
close $handle
if {[llength $files] == 0} { error "no sources in $list_file" }

# LIBRARIES
# abc reads plain Liberty only, so the compressed cell libraries are expanded first. Each run
# expands into its own folder because units run in parallel.
set lib_dir [file join $out lib $top]
file mkdir $lib_dir
set cell_libs {}
foreach pattern {AO_RVT_SS INVBUF_RVT_SS OA_RVT_SS SIMPLE_RVT_SS SEQ_RVT_SS} {
  foreach path [glob [file join $platform lib NLDM asap7sc7p5t_${pattern}_nldm_*.lib*]] {
    set name [file rootname [file tail $path]]
    if {[file extension $path] eq ".gz"} {
      exec gzip -dc $path > [file join $lib_dir $name]
      lappend cell_libs [file join $lib_dir $name]
    } else {
      lappend cell_libs $path
    }
  }
}
set macro_libs [glob [file join $platform lib NLDM fake*.lib]]
set liberty_args {}
foreach lib [concat $cell_libs $macro_libs] { lappend liberty_args -liberty $lib }
foreach lib $macro_libs { read_liberty -lib $lib }

# SYNTHESIS
# A module of BLY_BOXES is left out of the elaboration, and its netlist is read as a black box
# where the design instances it.
set box_args {}
foreach box $boxes {
  if {$box ne $top} { lappend box_args --blackboxed-module $box }
}
read_slang --top $top -G MAX_WIDTH=$max_width {*}$box_args {*}$files
set count_file [file join $lib_dir count.txt]
set used_boxes {}
foreach box $boxes {
  if {$box eq $top} { continue }
  tee -q -o $count_file select -count t:$box
  set handle [open $count_file]
  set count [lindex [read $handle] 0]
  close $handle
  if {$count > 0} {
    read_verilog -lib [file join $out $box.v]
    lappend used_boxes $box
    # The frontend gives a black box instance every constant of the module body as a parameter,
    # which the netlist does not have, so they are dropped.
    tee -q -o $count_file dump t:$box
    set handle [open $count_file]
    set unset_args {}
    foreach {line name} [regexp -all -inline -line {^ +parameter \\(\S+) } [read $handle]] {
      if {[lsearch -exact $unset_args $name] < 0} { lappend unset_args -unset $name }
    }
    close $handle
    if {$unset_args ne ""} { setparam {*}$unset_args t:$box }
  }
}
hierarchy -check -top $top
# A black box may hold black boxes of its own, which the timing of this module links as well.
for {set index 0} {$index < [llength $used_boxes]} {incr index} {
  set handle [open [file join $out [lindex $used_boxes $index].boxes.txt]]
  foreach inner [split [string trim [read $handle]] "\n"] {
    if {$inner ne "" && [lsearch -exact $used_boxes $inner] < 0} { lappend used_boxes $inner }
  }
  close $handle
}
# Carry chains are mapped to Kogge-Stone lookahead, as in the layout flow. The generic abc pass can
# be left out, because its fraig step ran for over an hour on the constant-multiplier networks of
# the 4x4 MTS units, and the cell mapping below restructures the logic in any case.
set synth_args {}
if {[setting BLY_GENERIC_ABC 1] == 0} { lappend synth_args -noabc }
synth -top $top -flatten {*}$synth_args \
  -extra-map [file join $::env(FLOW_HOME) platforms common lcu_kogge_stone.v]
# Flops take the names of the signals they drive, so the timing reports name them.
yosys rename -wire -suffix _reg t:\$_*DFF*
# The same cells are kept out as in the layout flow.
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set cell_args {}
foreach lib $cell_libs { lappend cell_args -liberty $lib }
dfflibmap {*}$cell_args {*}$dont_use
# The mapping script of the layout flow buffers and sizes every net against the clock period of
# the constraints, with the driver and load that the layout flow gives abc for this platform.
set handle [open [file join $root syn constraints.sdc]]
set sdc [read $handle]
close $handle
if {![regexp -line {^set clk_period ([0-9.]+)} $sdc -> clock_period]} {
  error "no clk_period in syn/constraints.sdc"
}
set constraints [file join $lib_dir abc.constr]
set handle [open $constraints w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle
abc -script [file join $::env(FLOW_HOME) scripts abc_speed.script] -constr $constraints \
  -D $clock_period {*}$cell_args {*}$dont_use
opt_clean
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
select -assert-none t:\$*
tee -o [file join $out $top.stat.txt] stat {*}$liberty_args
write_verilog -noattr [file join $out $top.v]
set handle [open [file join $out $top.boxes.txt] w]
puts $handle [join $used_boxes "\n"]
close $handle

set handle [open [file join $out libraries.txt] w]
puts $handle [join [concat $cell_libs $macro_libs] "\n"]
close $handle

# HIERARCHY
# A module that holds black boxes is linked with their netlists, so the report of a stage counts
# its transforms and the report of the top counts the whole design.
if {$used_boxes ne ""} {
  design -reset
  foreach lib [concat $cell_libs $macro_libs] { read_liberty -lib $lib }
  foreach box $used_boxes { read_verilog [file join $out $box.v] }
  read_verilog [file join $out $top.v]
  hierarchy -check -top $top
  tee -o [file join $out $top.total.txt] stat -top $top {*}$liberty_args
}
