# Slack per corner and routed nets, read by check_reports.py
set checks_file [file join $::env(REPORTS_DIR) 6_final_checks.rpt]
set checks [open $checks_file w]

# Worst slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $checks "slack $corner $check none"
    } else {
      set slack [get_property [lindex $paths 0] slack]
      set endpoint [get_full_name [get_property [lindex $paths 0] endpoint]]
      puts $checks "slack $corner $check $slack $endpoint"
    }
  }
}

# Signal nets without wires
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
    puts $checks "unrouted [$net getName]"
  }
}
puts $checks "nets $signal_nets unrouted $unrouted_nets"

close $checks
