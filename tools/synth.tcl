# Synthesis of the default build of one block

set root [file normalize [file join [file dirname [info script]] ..]]
set top sqb_top
set units {u_host u_seq u_dma u_wbuf u_spad u_array u_post}
set out_dir [file join $root build synth]
if {[info exists ::env(SYNTH_TOP)]} { set top $::env(SYNTH_TOP) }
if {[info exists ::env(SYNTH_UNITS)]} { set units $::env(SYNTH_UNITS) }
if {[info exists ::env(SYNTH_DIR)]} { set out_dir [file normalize $::env(SYNTH_DIR)] }
file mkdir $out_dir
set platform [file join $::env(FLOW_HOME) platforms asap7]
set lib_dir [file join $platform lib NLDM]
set macros {fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64}

# Read one library file, and stop if a pattern matches none or several
proc read_one_liberty {pattern} {
  set matches [lsort [glob -nocomplain $pattern]]
  if {[llength $matches] != 1} {
    error "synth: $pattern matches [llength $matches] library files, not one"
  }
  read_liberty [lindex $matches 0]
}

# Read the slow-corner cells and the macros
puts "synth: reading the slow-corner libraries"
foreach name {AO OA INVBUF SIMPLE} {
  read_one_liberty [file join $lib_dir asap7sc7p5t_${name}_RVT_SS_nldm_*.lib.gz]
}
read_one_liberty [file join $lib_dir asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach macro $macros { read_liberty [file join $lib_dir $macro.lib] }
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the design from the flattened file list
set sources {}
set defines {}
set list_file [open [file join $out_dir design.f]]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq ""} { continue }
  if {[string match "+define+*" $line]} {
    lappend defines [string range $line 8 end]
  } elseif {[string match "*/macro_models/*" $line]} {
    # The macros come from their libraries as black boxes
    continue
  } else {
    lappend sources $line
  }
}
close $list_file
set options [list -top $top -define SYNTHESIS=1]
foreach definition $defines { lappend options -define $definition }

# Read and link the design
puts "synth: reading [llength $sources] sources"
read_rtl {*}$options {*}$sources
link_design $top
read_sdc [file join $root syn sqb_top.sdc]

# Build at the slow corner with the draw and the thread count fixed, and aim at 90% of the
# period. The unit figures time the nets that the build leaves to layout without buffers, and came
# out up to 200 ps behind the build's own estimate at the full period.
puts "synth: building the netlist"
set_thread_count 1
set_layout_estimate -figures {aim 0.9}
synthesize -effort medium -seed 0 -stages [file join $out_dir stages]
write_netlist [file join $out_dir $top.v]

# Report area, cells and memories
report_memories > [file join $out_dir memories.rpt]
report_design_area > [file join $out_dir area.rpt]
report_cell_usage > [file join $out_dir cells.rpt]
report_estimate -path_count 4 > [file join $out_dir estimate.rpt]

# Report setup timing, whole and by unit
report_wns -max > [file join $out_dir wns.rpt]
report_tns -max > [file join $out_dir tns.rpt]
report_checks -path_count 200 -format end > [file join $out_dir endpoints.rpt]
report_checks -path_count 20 > [file join $out_dir paths.rpt]
set unit_file [open [file join $out_dir units.rpt] w]
foreach unit $units {
  set unit_report [file join $out_dir paths_${unit}.rpt]
  report_checks -to [get_cells ${unit}.*] -path_count 10 > $unit_report
  set report_file [open $unit_report]
  set first_line [gets $report_file]
  close $report_file
  puts $unit_file "$unit: $first_line"
}
close $unit_file

# Summarize
set cell_file [open [file join $out_dir cells.rpt]]
set cell_text [read $cell_file]
close $cell_file
foreach macro $macros {
  set macro_count 0
  regexp "(\\d+)\\s+\[0-9.\]+\\s+$macro" $cell_text match macro_count
  puts "synth: $macro_count x $macro"
}
regexp {(\d+)\s+([0-9.]+)\s+cells} $cell_text match cell_count cell_area
puts "synth: $cell_count cells, area $cell_area um2"
puts "synth: worst setup slack [format %.1f [worst_slack -max]] ps,\
  total negative slack [format %.1f [total_negative_slack -max]] ps"
set unit_file [open [file join $out_dir units.rpt]]
foreach line [split [string trim [read $unit_file]] "\n"] { puts "synth: $line" }
close $unit_file
