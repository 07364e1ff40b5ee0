# STAGE
# TIMING_STAGE is synth (ideal clock, no wires) or final (propagated clock and
# the extracted parasitics of the routed block). At synth the netlist has been
# read by syn/time_synth.tcl in OpenSTA.
set stage [expr {[info exists ::env(TIMING_STAGE)] ? $::env(TIMING_STAGE) : "synth"}]
if {$stage eq "final"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    puts "error: $spef is missing"
    exit 1
  }
  read_spef $spef
  set prefix final

  # UNROUTED NETS
  # A signal net with two or more pins and no wire counts.
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
} else {
  set prefix syn
}

# PATH GROUPS
# Port paths are reported apart from register paths because the inputs, resets
# included, are still unbuffered after synthesis and would hide internal paths.
group_path -name input_ports -from [all_inputs -no_clocks]
group_path -name output_ports -to [all_outputs]

set report_dir $::env(REPORTS_DIR)
set summary [open $report_dir/${prefix}_timing_summary.txt w]

# CORNER REPORTS
foreach corner $::env(CORNERS) {
  set report $report_dir/${prefix}_timing_$corner.rpt
  report_checks -scenes $corner -path_delay max -group_path_count 5 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $report
  report_checks -scenes $corner -path_delay min -group_path_count 2 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report

  foreach group {clk input_ports output_ports} {
    set paths [find_timing_paths -scenes $corner -path_delay max -path_group $group]
    if {[llength $paths] == 0} {
      puts $summary [format "%-3s setup %-12s no path" $corner $group]
    } else {
      set path [lindex $paths 0]
      puts $summary [format "%-3s setup %-12s %9.1f ps  %s -> %s" $corner $group \
        [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
  puts $summary [format "%-3s setup WNS %.1f ps, TNS %.1f ps, hold WNS %.1f ps" $corner \
    [sta::worst_slack -corner $corner -max] \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min]]
}

# CLOCK INSERTION DELAY
# The smallest insertion delay at BC bounds the minimum input delay of the SDC.
if {$stage eq "final"} {
  foreach corner $::env(CORNERS) {
    report_clock_latency -scenes $corner -digits 1 > $report_dir/final_clock_latency_$corner.rpt
  }
  puts $summary "unrouted nets $unrouted"
}
close $summary
