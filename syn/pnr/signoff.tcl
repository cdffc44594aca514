set results $env(PNR_RESULTS)
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macro_libs [list $lib_dir/fakeram7_2048x39.lib $lib_dir/fakeregfile_64x64.lib \
  $lib_dir/fakeregfile_32x46.lib]
array set corner_tag {WC SS BC FF}
set cell_libs {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz
  OA_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib SIMPLE_RVT_%s_nldm_211120.lib.gz}

# LIBRARIES
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $cell_libs {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_[format $lib $corner_tag($corner)]
  }
  foreach lib $macro_libs {
    read_liberty -corner $corner $lib
  }
}

# DESIGN
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
source $env(FLOW_HOME)/platforms/asap7/setRC.tcl
read_spef $results/6_final.spef

# One "name value" line for each figure.
set out [open $env(PNR_OUT) w]

# WIRING
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets $unrouted"

# TIMING AT EACH CORNER
# The scene commands answer in seconds, written here in picoseconds.
foreach corner {WC BC} {
  set name [string tolower $corner]
  foreach {check min_max} {setup max hold min} {
    set scene [sta::find_scene $corner]
    set worst [expr {1e12 * [sta::worst_slack_scene $scene $min_max]}]
    set total [expr {1e12 * [sta::total_negative_slack_scene_cmd $scene $min_max]}]
    puts $out "${name}_${check}_wns [format %.1f $worst]"
    puts $out "${name}_${check}_tns [format %.1f $total]"
  }
}
close $out

foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -digits 1
  report_checks -corner $corner -path_delay min -digits 1
}
