# Sign-off figures of the risk gate, and figures of its own

source [file join [file dirname [info script]] signoff.tcl]

set block [ord::get_db_block]
set report [open $::env(REPORTS_DIR)/6_gate.rpt w]

# Size. The hold buffers come from the repair's own report in the flow logs,
# which the make target adds to this report.
set standard 0
set taps 0
set fill 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if { [$master isBlock] } {
    incr macros
  } elseif { $type eq "CORE_SPACER" } {
    incr fill
  } else {
    incr standard
    if { $type eq "CORE_WELLTAP" } {
      incr taps
    }
  }
}
set core [$block getCoreArea]
set core_area [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]

puts $report "cells $standard standard (fill excluded, $taps taps), $fill fill, $macros macros"
puts $report [format "core_area %.1f um2 (%.2f by %.2f um)" $core_area \
  [ord::dbu_to_microns [$core dx]] [ord::dbu_to_microns [$core dy]]]

# Watched paths
#
# The decide loop runs from the check unit's decide registers through
# decide_pass into the exposure flops. The exposure read ends at the two leg
# registers of prepare and starts anywhere, because the 96-way select in
# fetch takes the exposure flops, the leg indexes and the bypass of the legs
# that decide writes.
proc unit_registers { pattern } {
  set cells {}
  foreach cell [all_registers -cells] {
    if { [string match $pattern [get_full_name $cell]] } {
      lappend cells $cell
    }
  }
  return $cells
}

proc path_slack { from to direction corner } {
  set ends [find_timing_paths {*}$from -to $to -path_delay $direction \
    -corner $corner -group_path_count 1]
  if { [llength $ends] == 0 } {
    return none
  }
  return [format "%.1f" [get_property [lindex $ends 0] slack]]
}

set watched [dict create \
  decide_loop {u_check.decide_* u_exposure.g_entry*} \
  exposure_read {{} u_exposure.prepare_leg*}]

dict for {name patterns} $watched {
  lassign $patterns from_pattern to_pattern
  set to [unit_registers $to_pattern]
  set found [expr { [llength $to] > 0 }]
  set from {}
  if { $from_pattern ne "" } {
    set starts [unit_registers $from_pattern]
    set found [expr { $found && [llength $starts] > 0 }]
    set from [list -from $starts]
  }
  foreach corner $::env(CORNERS) {
    foreach {check direction} {setup max hold min} {
      if { !$found } {
        puts $report "path $name $corner $check missing"
      } else {
        puts $report "path $name $corner $check [path_slack $from $to $direction $corner]"
      }
    }
  }
}

# Port constraints
#
# Every data port must start or end a timed path at both its minimum and
# its maximum delay. A port that reaches no register (an unused address bit,
# a response bit tied to 0) has no path to time and is listed apart. kill_in
# is a false path by the constraints, because it only reaches the first flop
# of its synchronizer.
proc port_connected { port } {
  set name [get_full_name $port]
  if { [get_property $port direction] eq "input" } {
    foreach pin [get_fanout -from $port -flat -endpoints_only] {
      if { [get_full_name $pin] ne $name } {
        return 1
      }
    }
  } else {
    foreach pin [get_fanin -to $port -flat -startpoints_only] {
      if { [get_full_name $pin] ne $name &&
           ([get_property $pin is_port] || [get_property $pin is_register_clock]) } {
        return 1
      }
    }
  }
  return 0
}

set unconstrained {}
set unconnected {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if { $name eq "clk" || $name eq "kill_in" } {
    continue
  }
  if { ![port_connected $port] } {
    lappend unconnected $name
    continue
  }
  if { [get_property $port direction] eq "input" } {
    set side -from
  } else {
    set side -to
  }
  foreach direction {min max} {
    if { [llength [find_timing_paths $side $port -path_delay $direction]] == 0 } {
      lappend unconstrained "$name/$direction"
    }
  }
}
puts $report "unconstrained_ports [llength $unconstrained] [join [lrange $unconstrained 0 19]]"
puts $report "unconnected_ports [llength $unconnected] [join $unconnected]"

close $report
puts "gate figures in $::env(REPORTS_DIR)/6_gate.rpt"
