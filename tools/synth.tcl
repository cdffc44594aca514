lassign $argv top file_list sdc_file out_dir threads stages_dir parameters

# FILE LIST
# Plain paths count from the current folder in a list given by -f and from
# the list's own folder in one given by -F, as in the simulators.
proc expand_list {list_file base} {
  set files {}
  set handle [open $list_file r]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $handle] ""]
  close $handle
  set words [regexp -all -inline {\S+} $words]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      set nested [file join $base [lindex $words $i]]
      set nested_base [expr {$word eq "-F" ? [file dirname $nested] : [pwd]}]
      lappend files {*}[expand_list $nested $nested_base]
    } elseif {[string match {[-+]*} $word]} {
      error "unexpected option $word in $list_file"
    } else {
      lappend files [file join $base $word]
    }
  }
  return $files
}

# LIBRARIES
# Slow corner, regular Vt, then the memory macros.
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_2048x39.lib
  fakeregfile_64x64.lib
  fakeregfile_32x46.lib
} {
  read_liberty $lib_dir/$lib
}

# The platform's own list of cells that layout does not place.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
set_thread_count $threads

# Parameters of the top, as NAME=VALUE words or a comma-separated list, for a
# unit or the top at a reduced size.
set parameter_args {}
foreach parameter [split [string map {"," " "} $parameters]] {
  if {$parameter ne ""} {
    lappend parameter_args -parameter $parameter
  }
}
read_rtl -top $top -define JH_ASAP7_MACROS {*}$parameter_args {*}[expand_list $file_list [pwd]]
set_design_rules -same_polarity
read_sdc $sdc_file

# The layout step keeps the stages for the equivalence check.
if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

# REPORTS
report_results > $out_dir/results.txt
report_memories > $out_dir/memories.txt
report_cell_usage -flat > $out_dir/cells.txt
report_cell_usage > $out_dir/cells_by_module.txt
report_worst_slack -digits 1 > $out_dir/worst_slack.txt
report_checks -path_count 20 -digits 1 > $out_dir/timing.txt
report_checks -path_count 2000 -format end -digits 1 > $out_dir/endpoints.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_self_check > $out_dir/self_check.txt
write_netlist $out_dir/$top.v
