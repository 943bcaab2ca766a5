# Slack per corner, routed nets and area, read by check_reports.py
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

# Macro and cell area of the final layout
set dbu [$block getDbUnitsPerMicron]
foreach group {macros cells physical} {
  set group_count($group) 0
  set group_area($group) 0
}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [$master isBlock] } {
    set group macros
  } elseif { [$master isFiller] || $type eq "CORE_WELLTAP" || [string match ENDCAP* $type] } {
    set group physical
  } else {
    set group cells
  }
  incr group_count($group)
  incr group_area($group) [expr { [$master getWidth] * [$master getHeight] }]
}
foreach group {macros cells physical} {
  puts $checks [format "area %s %d %.1f" $group $group_count($group) \
    [expr { double($group_area($group)) / $dbu / $dbu }]]
}

close $checks
