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
