source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# PATH GROUPS
# Port paths are reported apart from register paths because the inputs, resets
# included, are still unbuffered after synthesis and would hide internal paths.
group_path -name input_ports -from [all_inputs -no_clocks]
group_path -name output_ports -to [all_outputs]

set report_dir $::env(REPORTS_DIR)
set summary [open $report_dir/syn_timing_summary.txt w]

# CORNER REPORTS
foreach corner $::env(CORNERS) {
  set report $report_dir/syn_timing_$corner.rpt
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
  puts $summary [format "%-3s setup TNS %.1f ps, hold WNS %.1f ps" $corner \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min]]
}

close $summary
