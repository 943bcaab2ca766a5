# Slack and limit violations per corner, routed nets and area, read by check_reports.py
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

# Slew, load and fan-out limits per corner. Each corner's violators go to a report of their own,
# below a marker line per check, and their count is taken from it. The timer's own count over all
# corners goes beside them, so that the checker can tell a report it cannot read from a clean one.
set limit_checks {max_slew max_capacitance max_fanout}
foreach corner $::env(CORNERS) {
  set limits_file [file join $::env(REPORTS_DIR) 6_final_limits_$corner.rpt]
  close [open $limits_file w]
  foreach check $limit_checks {
    set marker [open $limits_file a]
    puts $marker "== $check"
    close $marker
    report_check_types -scenes $corner -$check -violators >> $limits_file
  }

  set limits [open $limits_file r]
  set check ""
  foreach check_name $limit_checks {
    set violations($check_name) 0
    set worst($check_name) ""
  }
  while { [gets $limits line] >= 0 } {
    if { [regexp {^== (\S+)$} $line -> name] } {
      set check $name
    } elseif { $check ne "" && [regexp {^(\S+)\s.*\(VIOLATED\)$} $line -> pin] } {
      incr violations($check)
      if { $worst($check) eq "" } {
        set worst($check) $pin
      }
    }
  }
  close $limits
  foreach check $limit_checks {
    puts $checks [string trimright "limits $corner $check $violations($check) $worst($check)"]
  }
}
puts $checks "limits all max_slew [sta::max_slew_violation_count]"
puts $checks "limits all max_capacitance [sta::max_capacitance_violation_count]"
puts $checks "limits all max_fanout [sta::max_fanout_violation_count]"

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
