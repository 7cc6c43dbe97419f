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
  if { [catch { hold_split_report $report $::env(UNIT_INSTANCES) } message] } {
    puts $report "hold_split failed [string map {\n { }} $message]"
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

# Clock arrival at the reference flop that the port delays count from, per
# corner, on its earliest and latest path. The constraints in force are
# written out to find the flop, and the arrival is read from its clock pin on
# the expanded clock path of the worst path that it launches. The specification
# gives these figures to the integrator, who must match them.
proc reference_clock_pin {} {
  set path [file join $::env(REPORTS_DIR) 6_reference.sdc]
  write_sdc $path
  set file [open $path r]
  set text [read $file]
  close $file
  if { [regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $text line pin] } {
    return $pin
  }
  return ""
}

proc pin_clock_arrival { pin corner direction } {
  sta::redirect_string_begin
  report_checks -from [get_pins $pin] -path_delay $direction -corner $corner \
    -format full_clock_expanded
  set text [sta::redirect_string_end]
  regsub -all {[][\\.^$*+?(){}|]} [string map {\\ {}} $pin] {\\&} quoted
  if { [regexp -line "^\\s*\[-0-9.\]+\\s+(\[-0-9.\]+)\\s+\[\\^v\]\\s+$quoted\\s" $text line arrival] } {
    return $arrival
  }
  return missing
}

proc reference_report { report } {
  set reference [reference_clock_pin]
  foreach corner $::env(CORNERS) {
    if { $reference eq "" } {
      puts $report "reference_latency $corner none"
    } else {
      puts $report [format "reference_latency %s %s %s %s" $corner \
        [pin_clock_arrival $reference $corner min] [pin_clock_arrival $reference $corner max] \
        [string map {\\ {}} $reference]]
    }
  }
}

if { [catch { reference_report $report } message] } {
  puts $report "reference_latency failed [string map {\n { }} $message]"
}

# Worst path from an input port and to an output port per corner and check
proc port_path_report { report } {
  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }
  set inputs {}
  foreach port [all_inputs] {
    if { [get_full_name $port] ni $clock_ports } {
      lappend inputs $port
    }
  }
  foreach corner $::env(CORNERS) {
    foreach {check direction} {setup max hold min} {
      foreach {side ports} [list input [list -from $inputs] output [list -to [all_outputs]]] {
        set ends [find_timing_paths {*}$ports -path_delay $direction -corner $corner \
          -group_path_count 1]
        set end ""
        foreach path_end $ends {
          if { $end eq "" || [get_property $path_end slack] < [get_property $end slack] } {
            set end $path_end
          }
        }
        if { $end eq "" } {
          puts $report "port_slack $corner $check $side none"
        } else {
          puts $report [format "port_slack %s %s %s %.1f %s %s" $corner $check $side \
            [get_property $end slack] [get_full_name [get_property $end startpoint]] \
            [get_full_name [get_property $end endpoint]]]
        }
      }
    }
  }
}

if { [catch { port_path_report $report } message] } {
  puts $report "port_slack failed [string map {\n { }} $message]"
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
