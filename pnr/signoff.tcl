# SLACK BY CORNER AND UNROUTED NETS
set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  puts $signoff_file [format "corner %s setup %.3f hold %.3f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# A signal net with more than one pin and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} { incr unrouted }
}
puts $signoff_file "unrouted_nets $unrouted"
close $signoff_file
