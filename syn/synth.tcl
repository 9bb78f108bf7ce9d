# Full-width synthesis for make synth: yosys -c syn/synth.tcl
# Environment: BLY_LIST (file list), BLY_TOP, BLY_MAX_WIDTH, BLY_OUT (output folder).
yosys -import

set root [file normalize [file join [file dirname [info script]] ..]]
proc setting {name default} {
  if {[info exists ::env($name)]} { return $::env($name) }
  return $default
}
set list_file [setting BLY_LIST [file join $root rtl bly_venc.f]]
set top [setting BLY_TOP bly_venc_top]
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
# abc reads plain Liberty only, so the compressed cell libraries are expanded first.
set cell_libs {}
foreach pattern {AO_RVT_SS INVBUF_RVT_SS OA_RVT_SS SIMPLE_RVT_SS SEQ_RVT_SS} {
  foreach path [glob [file join $platform lib NLDM asap7sc7p5t_${pattern}_nldm_*.lib*]] {
    set name [file rootname [file tail $path]]
    if {[file extension $path] eq ".gz"} {
      exec gzip -dc $path > [file join $out $name]
      lappend cell_libs [file join $out $name]
    } else {
      lappend cell_libs $path
    }
  }
}
set macro_libs [glob [file join $platform lib NLDM fake*.lib]]
foreach lib $macro_libs { read_liberty -lib $lib }

# SYNTHESIS
read_slang --top $top -G MAX_WIDTH=$max_width {*}$files
hierarchy -check -top $top
synth -top $top -flatten
# The same cells are kept out as in the layout flow.
set liberty_args {}
foreach lib $cell_libs { lappend liberty_args -liberty $lib }
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
dfflibmap {*}$liberty_args {*}$dont_use
abc -D 2083 {*}$liberty_args {*}$dont_use
opt_clean
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o [file join $out stat.txt] stat {*}$liberty_args
write_verilog -noattr [file join $out $top.v]

set handle [open [file join $out libraries.txt] w]
puts $handle [join [concat $cell_libs $macro_libs] "\n"]
close $handle
