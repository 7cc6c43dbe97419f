# Figures of a whole top: its size, its port delays and the worst path
# between two units

# Standard cells without fill (well taps among them), the macros and the
# core area. The hold buffers come from the repair's own report in the flow
# logs, which the make target adds to this report.
proc size_report { report } {
  set block [ord::get_db_block]
  set cells 0
  set fill 0
  set macros 0
  set taps 0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master isBlock] } {
      incr macros
    } elseif { [$master getType] eq "CORE_SPACER" || [string match FILLER* [$master getName]] } {
      incr fill
    } else {
      incr cells
      if { [$master getType] eq "CORE_WELLTAP" || [string match TAPCELL* [$master getName]] } {
        incr taps
      }
    }
  }
  set core [$block getCoreArea]
  puts $report "cells $cells"
  puts $report "taps $taps"
  puts $report "fill $fill"
  puts $report "macros $macros"
  puts $report [format "core_area %.1f %.1f %.1f" [ord::dbu_to_microns [$core dx]] \
    [ord::dbu_to_microns [$core dy]] \
    [expr { [ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]] }]]
}

# Hold buffers by the register they pad
#
# The finished layout does not say which buffers the hold repair added, only
# their names do (hold<n>), so this split goes by name. Its total is printed
# beside it to be compared with the repair's own count. Synthesis keeps the
# unit in the names of registers only, so a buffer belongs to the unit of the
# nearest register or macro downstream of it (or to an output port), and it
# pads a port path when the nearest start point upstream is an input port
# rather than a register. Each line reads
#   hold_split UNIT FROM_REGISTERS FROM_PORTS
proc is_hold_buffer { inst } {
  return [regexp {^hold[0-9]+$} [$inst getName]]
}

proc is_state { inst } {
  set master [$inst getMaster]
  return [expr { [$master isBlock] || [$master isSequential] }]
}

# Nearest register, macro or port from a net, downstream or upstream
proc nearest_end { net downstream units } {
  set queue [list $net]
  set seen [dict create $net 1]
  while { [llength $queue] > 0 && [dict size $seen] < 400 } {
    set queue [lassign $queue net]
    foreach bterm [$net getBTerms] {
      if { [$bterm getIoType] eq [expr { $downstream ? "OUTPUT" : "INPUT" }] } {
        return port
      }
    }
    foreach iterm [$net getITerms] {
      if { $downstream ? ![$iterm isInputSignal] : ![$iterm isOutputSignal] } {
        continue
      }
      set inst [$iterm getInst]
      if { [is_state $inst] } {
        set unit [unit_of_name [$inst getName] $units]
        return [expr { $unit eq "" ? "top" : $unit }]
      }
      foreach next [$inst getITerms] {
        if { $downstream ? ![$next isOutputSignal] : ![$next isInputSignal] } {
          continue
        }
        set other [$next getNet]
        if { $other ne "NULL" && ![dict exists $seen $other] } {
          dict set seen $other 1
          lappend queue $other
        }
      }
    }
  }
  return unknown
}

proc pin_net { inst output } {
  foreach iterm [$inst getITerms] {
    if { $output ? [$iterm isOutputSignal] : [$iterm isInputSignal] } {
      return [$iterm getNet]
    }
  }
  return NULL
}

proc hold_split_report { report units } {
  set names [concat $units top port unknown]
  foreach name $names {
    dict set from_registers $name 0
    dict set from_ports $name 0
  }
  set named 0
  foreach inst [[ord::get_db_block] getInsts] {
    if { ![is_hold_buffer $inst] } {
      continue
    }
    incr named
    set load [nearest_end [pin_net $inst 1] 1 $units]
    set start [nearest_end [pin_net $inst 0] 0 $units]
    if { $start eq "port" } {
      dict incr from_ports $load
    } else {
      dict incr from_registers $load
    }
  }
  puts $report "hold_named $named"
  foreach name $names {
    puts $report "hold_split $name [dict get $from_registers $name] [dict get $from_ports $name]"
  }
}

# Worst path between two units of a top, per corner and check
#
# UNIT_INSTANCES names the unit instances of the top. A register belongs to
# the unit whose instance name starts its own. For each unit we ask for the
# worst path from its registers to the registers of every other unit, and
# keep the worst over all units. Each line reads
#   crossing CORNER CHECK SLACK START_UNIT END_UNIT STARTPOINT ENDPOINT
# or "crossing CORNER CHECK failed REASON" when no figure could be taken.

proc unit_of_name { name units } {
  set plain [string map {\\ {}} $name]
  foreach unit $units {
    if { [regexp "^${unit}\[/.\]" $plain] } {
      return $unit
    }
  }
  return ""
}

proc crossing_report { report units } {
  set members [dict create]
  foreach unit $units {
    dict set members $unit {}
  }
  set outside 0
  foreach cell [all_registers -cells] {
    set unit [unit_of_name [get_full_name $cell] $units]
    if { $unit eq "" } {
      incr outside
    } else {
      dict lappend members $unit $cell
    }
  }
  puts "crossing paths: [llength [all_registers -cells]] registers, $outside outside the units"

  foreach corner $::env(CORNERS) {
    foreach {check direction} {setup max hold min} {
      set worst {}
      foreach unit $units {
        set from [dict get $members $unit]
        set to {}
        foreach other $units {
          if { $other ne $unit } {
            lappend to {*}[dict get $members $other]
          }
        }
        if { [llength $from] == 0 || [llength $to] == 0 } {
          continue
        }
        set ends [find_timing_paths -from $from -to $to -path_delay $direction \
          -corner $corner -group_path_count 1 -endpoint_path_count 1]
        foreach path_end $ends {
          set slack [sta::time_sta_ui [$path_end slack]]
          if { $worst eq "" || $slack < [lindex $worst 0] } {
            set start [get_full_name [$path_end startpoint]]
            set end [get_full_name [[$path_end vertex] pin]]
            set worst [list $slack $unit [unit_of_name $end $units] $start $end]
          }
        }
      }
      if { $worst eq "" } {
        puts $report "crossing $corner $check failed no path between units"
      } else {
        lassign $worst slack start_unit end_unit start end
        puts $report [format "crossing %s %s %.1f %s %s %s %s" $corner $check $slack \
          $start_unit $end_unit $start $end]
      }
    }
  }
}

# Ports with both a minimum and a maximum delay, from the constraints in
# force, written out and read back. Clock and supply ports need none.
proc port_delay_report { report } {
  set block [ord::get_db_block]
  set path [file join $::env(REPORTS_DIR) 6_signoff_constraints.sdc]
  write_sdc $path
  set file [open $path r]
  set text [read $file]
  close $file

  set given [dict create]
  set pattern {^set_(input|output)_delay\s.*-(min|max)\s.*\[get_ports \{([^\}]+)\}\]}
  foreach {line kind bound port} [regexp -all -inline -line $pattern $text] {
    dict set given "$kind $bound $port" 1
  }

  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }

  set ports 0
  set missing {}
  foreach port [get_ports *] {
    set name [get_full_name $port]
    if { $name in $clock_ports } {
      continue
    }
    set bterm [$block findBTerm $name]
    if { $bterm ne "NULL" && [$bterm getSigType] in {POWER GROUND} } {
      continue
    }
    set kind [expr { [get_property $port direction] eq "input" ? "input" : "output" }]
    incr ports
    foreach bound {min max} {
      if { ![dict exists $given "$kind $bound $name"] } {
        lappend missing "$name:$bound"
      }
    }
  }
  puts $report "port_delays $ports [llength $missing] [lrange $missing 0 9]"
}
