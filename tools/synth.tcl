# Synthesis of one top at the ASAP7 slow corner
#   gatesyn tools/synth.tcl TOP OUTDIR SDC FILELIST DEFINES KEEP LIBS..
# KEEP lists the unit modules whose hierarchy is kept, so that slack can be
# reported per unit. The macro libraries must come last in LIBS, because the
# first library read sets the time unit.

lassign $argv top out_dir sdc file_list defines keep
set libs [lrange $argv 6 end]

file mkdir $out_dir
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Registers keep their polarity, so that equivalence checks can pair them
set_design_rules -same_polarity

# File list with +incdir+ lines, relative to the repository
set sources {}
set includes {}
set f [open $file_list r]
foreach line [split [read $f] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
close $f

set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -I $dir
}
foreach define $defines {
  lappend read_args -D $define
}
read_verilog {*}$read_args {*}$sources

set_reset_inputs rst
if {[llength $keep] > 0} {
  set_keep_hierarchy {*}$keep
}
link_design $top
read_sdc $sdc

# A timing-first goal can be asked for per top (SYNTH_GOAL=speed)
if {[info exists ::env(SYNTH_GOAL)] && $::env(SYNTH_GOAL) ne ""} {
  synthesize -effort high -goal $::env(SYNTH_GOAL)
} else {
  synthesize -effort high
}

# Reports at the clock of the constraints, never at a relaxed one
report_design_area > $out_dir/area.rpt
stat > $out_dir/cells.rpt
stat -flat > $out_dir/cells_flat.rpt
report_results > $out_dir/results.rpt
report_worst_slack -max -as_given > $out_dir/worst_slack.rpt
report_checks -path_count 20 -as_given > $out_dir/paths.rpt
report_checks -group_path_count 100000 -format end -as_given > $out_dir/endpoints.rpt
write_netlist $out_dir/$top.v
