# Slow-corner timing of the synthesized netlist

set root [file normalize [file join [file dirname [info script]] ..]]
set top sqb_top
set units {u_host u_seq u_dma u_wbuf u_spad u_array u_post}
set out_dir [file join $root build synth]
if {[info exists ::env(SYNTH_TOP)]} { set top $::env(SYNTH_TOP) }
if {[info exists ::env(SYNTH_UNITS)]} { set units $::env(SYNTH_UNITS) }
if {[info exists ::env(SYNTH_DIR)]} { set out_dir [file normalize $::env(SYNTH_DIR)] }
set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]

# Read the slow-corner cells, the macros and the netlist
puts "timing: reading the netlist"
foreach pattern {AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz
    INVBUF_RVT_SS_nldm_220122.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty [file join $lib_dir asap7sc7p5t_$pattern]
}
foreach macro {fakeram7_2048x39 fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64} {
  read_liberty [file join $lib_dir $macro.lib]
}
read_verilog [file join $out_dir $top.v]
link_design $top
read_sdc [file join $root syn sqb_top.sdc]

# Report setup and hold without wire loads, whole and by unit
report_checks -path_delay max -group_path_count 20 -format end > [file join $out_dir setup_nowire.rpt]
report_checks -path_delay min -group_path_count 20 > [file join $out_dir hold.rpt]
report_checks -path_delay min -group_path_count 200 -format end > [file join $out_dir hold_endpoints.rpt]
puts "timing: worst setup slack without wires [format %.1f [worst_slack -max]] ps"
puts "timing: worst hold slack [format %.1f [worst_slack -min]] ps,\
  total negative hold slack [format %.1f [total_negative_slack -min]] ps"
foreach unit $units {
  set ends [get_pins -quiet -hierarchical ${unit}.*/D]
  set worst_path [find_timing_paths -path_delay min -to $ends -group_path_count 1]
  if {[llength $worst_path] == 0} { continue }
  set path [lindex $worst_path 0]
  puts "timing: $unit worst hold slack [format %.1f [get_property $path slack]] ps\
    at [get_full_name [get_property $path endpoint]]"
}
