source $::env(SCRIPTS_DIR)/load.tcl

# NEN_STAGE is synth for the mapped netlist with ideal clocks, or pnr for the routed block
# with extracted parasitics and propagated clocks.
set stage $::env(NEN_STAGE)
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # Before placement the reset nets are still unbuffered, so only data pins are timed here.
  sta::set_recovery_removal_checks_enabled 0
  set checks {max WC min BC}
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set checks {max WC max BC min WC min BC}
}

set summary [open $::env(REPORTS_DIR)/${stage}_timing.txt w]
set report $::env(REPORTS_DIR)/${stage}_paths.rpt
file delete $report

# WORST SLACK PER CLOCK
foreach clock [get_clocks *] {
  set name [get_name $clock]
  foreach {check corner} $checks {
    set paths [find_timing_paths -path_delay $check -scenes $corner -path_group $name \
      -group_path_count 1 -sort_by_slack]
    set kind [expr {$check eq "max" ? "setup" : "hold"}]
    if {[llength $paths] == 0} {
      puts $summary [format "%-14s %-5s %-3s %10s  %-8s" $name $kind $corner - unconstrained]
      continue
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set verdict [expr {$slack < 0 ? "VIOLATED" : "met"}]
    puts $summary [format "%-14s %-5s %-3s %10.1f  %-8s %s -> %s" $name $kind $corner $slack \
      $verdict [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    report_checks -path_delay $check -scenes $corner -path_group $name -group_path_count 5 \
      -fields {fanout cap slew} -digits 1 >> $report
  }
}

# PORT DELAYS
# Every data port must carry both a minimum and a maximum delay. They are read back from the
# constraints as loaded, where write_sdc gives each port and bound its own line.
set constraints $::env(REPORTS_DIR)/${stage}_constraints.sdc
write_sdc -no_timestamp $constraints
set bounds [dict create]
set in [open $constraints]
while {[gets $in line] >= 0} {
  if {[regexp {^set_(input|output)_delay \S+ .*-(min|max) .*\[get_ports \{(.+)\}\]$} $line \
      match direction bound port]} {
    dict set bounds $direction $port $bound 1
  }
}
close $in

set clock_sources {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_sources [get_full_name $source]
  }
}
set missing [open $::env(REPORTS_DIR)/${stage}_port_delays.txt w]
set unbounded 0
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_sources} {
      continue
    }
    foreach bound {min max} {
      if {![dict exists $bounds $direction $name $bound]} {
        puts $missing "$direction $name has no $bound delay"
        incr unbounded
      }
    }
  }
}
close $missing
puts $summary "ports without minimum and maximum delay $unbounded"

# ROUTING
if {$stage eq "pnr"} {
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  puts $summary "unrouted nets $unrouted"
}
close $summary

# CONSTRAINT CHECK
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock -loops \
  > $::env(REPORTS_DIR)/${stage}_check_setup.txt
