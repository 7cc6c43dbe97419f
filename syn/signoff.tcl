# Sign-off figures of a finished layout, one line each

set report_path $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_path w]

# Worst slack per corner on the extracted parasitics
foreach corner $::env(CORNERS) {
  foreach {check direction} {setup max hold min} {
    set slack [worst_slack -$direction -corner $corner]
    if { $slack > 1e29 } {
      puts $report "slack $corner $check none"
    } else {
      puts $report [format "slack %s %s %.1f" $corner $check $slack]
    }
  }
}

# Size, port delays and the worst path between two units, for a top that
# names its unit instances. A report that could not be taken leaves a failed line, which
# fails the layout.
if { [info exists ::env(UNIT_INSTANCES)] && $::env(UNIT_INSTANCES) ne "" } {
  source [file join [file dirname [info script]] top_report.tcl]
  if { [catch { size_report $report } message] } {
    puts $report "size failed [string map {\n { }} $message]"
  }
  if { [catch { port_delay_report $report } message] } {
    puts $report "port_delays failed [string map {\n { }} $message]"
  }
  if { [catch { crossing_report $report $::env(UNIT_INSTANCES) } message] } {
    puts $report "crossing all all failed [string map {\n { }} $message]"
  }
}

# Clock insertion per corner, earliest and latest register clock pin with the
# macros included
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -corner $corner -digits 1
  set latency [sta::redirect_string_end]
  set early {}
  set late {}
  foreach {line min max} [regexp -all -inline -line {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency$} $latency] {
    lappend early $min
    lappend late $max
  }
  if { [llength $early] == 0 } {
    puts $report "clock_latency $corner missing"
  } else {
    puts $report [format "clock_latency %s %.1f %.1f" $corner \
      [tcl::mathfunc::min {*}$early] [tcl::mathfunc::max {*}$late]]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
    if { $unrouted <= 10 } {
      puts "unrouted net [$net getName]"
    }
  }
}
puts $report "unrouted_nets $unrouted"

# Violations left by the detailed router
set drc_path $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_path] } {
  set drc [open $drc_path r]
  set violations [regexp -all -line {^\s*violation type:} [read $drc]]
  close $drc
  puts $report "route_drc $violations"
} else {
  puts $report "route_drc missing"
}

close $report
puts "sign-off figures in $report_path"
