# Synthesis of one top at the ASAP7 slow corner: gatesyn tools/synth.tcl TOP OUTDIR BUILD [NAME=VALUE ..]
lassign $argv top out_dir build
set file_list rtl/gmd_$build.f
set overrides [lrange $argv 3 end]
file mkdir $out_dir

# LIBRARIES
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
read_liberty [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
# Macros come last because the first library read sets the time unit (ps here, ns in theirs).
read_liberty {*}[lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# SOURCES
proc read_list {path files_var params_var} {
  upvar $files_var files
  upvar $params_var params
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*} $line ""]]
    if {$line eq ""} continue
    if {[string match "-G*" $line]} {
      lappend params [string range $line 2 end]
    } elseif {[string match "-f *" $line]} {
      read_list [string trim [string range $line 3 end]] files params
    } elseif {[string match "rtl/lib/macros/*" $line]} {
      # Simulation models of the macros; synthesis links the Liberty cells instead.
      continue
    } else {
      lappend files $line
    }
  }
  close $handle
}
set files {}
set params {}
read_list $file_list files params

# A unit top takes only the build parameters that it declares.
set top_text ""
foreach file $files {
  if {[file rootname [file tail $file]] eq $top} {
    set handle [open $file]
    set top_text [read $handle]
    close $handle
  }
}
set declared {}
foreach param $params {
  set name [lindex [split $param =] 0]
  if {[regexp "\\mparameter(\\s+\\w+)*?\\s+$name\\M" $top_text]} { lappend declared $param }
}
set params [concat $declared $overrides]
set options {}
foreach param $params { lappend options -parameter $param }
set_design_rules -same_polarity
set_reset_inputs rst_n
# Copies of address and pointer registers in the RTL share out wide fan-outs, so equal
# registers are not merged.
set_keep_registers
read_rtl -top $top {*}$options {*}$files
link_design $top
read_sdc syn/gmd.sdc

# SYNTHESIS
if {[info exists ::env(SYNTH_THREADS)]} { set_thread_count $::env(SYNTH_THREADS) }
# Area recovery otherwise spends all slack against the layout estimate, which is less
# pessimistic than the ideal-clock report_checks, so wide adders end up missing it.
# make exports SYNTH_AIM= from its command line as an empty variable, which means no margin.
if {[info exists ::env(SYNTH_AIM)] && $::env(SYNTH_AIM) ne ""} {
  set_layout_estimate -figures [list aim $::env(SYNTH_AIM)]
}
# The stages guide the equivalence check of the routed netlist.
set stage_options {}
if {[info exists ::env(SYNTH_STAGES)]} { lappend stage_options -stages $::env(SYNTH_STAGES) }
synthesize -effort medium -goal speed {*}$stage_options
write_verilog $out_dir/$top.v

# REPORTS
# report_checks times ideal clocks, fan-out wires and no layout buffers, so it can show a miss
# where the layout estimate of FLOW-040 and report_estimate meet the clock.
report_results
report_estimate -path_count 3
report_worst_slack -max
report_worst_slack -min
report_checks -path_count 5 -format full
report_checks -group_path_count 10 -format end
# Every failing endpoint, one line each, to group the misses by unit and stage.
report_checks -group_path_count 100000 -slack_max 0 -format end
report_design_area
report_memories
report_cell_usage -flat
