# NAMED PATHS
# Each entry is a label and the report_checks arguments that select the path.
# Names follow the instance paths of the synthesized top, where a slash
# separates the modules that synthesis kept. Paths that
# the resets would hide start at named registers of the arbiter, because the
# resets are unbuffered until placement.
proc cells_named {pattern} {
  return [get_cells -quiet $pattern]
}

proc gate_enables {pattern} {
  set pins {}
  foreach cell [get_cells -quiet $pattern] {
    lappend pins {*}[get_pins -quiet -of_objects $cell -filter "direction == input"]
  }
  return $pins
}

set commit_registers [cells_named {u_decoder.u_arbiter.u_select/commit*}]
set budget_registers [cells_named {u_decoder.u_arbiter.u_check/budget*}]
set grant_registers [cells_named {u_decoder.u_arbiter.u_select/committed*}]
# The flips merged by slot and the commit tile are registers named after the
# interface signals that they drive.
set slot_flip_registers [concat [cells_named {u_decoder.u_arbiter.u_select/flips.*_flip_*}] \
  [cells_named {u_decoder.u_arbiter.u_select/flips.tile*}]]
set paths [list \
  "commit to store zero flags" \
    [list -from $commit_registers -to [cells_named {u_decoder.u_store.g_store*/zero*}]] \
  "bank clock gate enables" \
    [list -to [gate_enables {u_decoder.g_bank*u_bank/u_clock_gate.u_cell}]] \
  "scheduler gating state" \
    [list -to [cells_named {u_decoder.u_sched/gated*}]] \
  "store read selects" \
    [list -to [cells_named {u_decoder.u_store.u_read/read_syndromes*}]] \
  "store unit read selects" \
    [list -to [concat [cells_named {read_syndromes*}] [cells_named {u_read/read_syndromes*}]]] \
  "store unit touched lookup" \
    [list -to [get_ports -quiet {*lookup_touched*}]] \
  "arbiter budget scan" \
    [list -from $budget_registers -to [cells_named {u_decoder.u_arbiter.u_budget/select_admitted*}]] \
  "arbiter select loop" \
    [list -from $grant_registers -to $grant_registers] \
  "arbiter to window flip states" \
    [list -from $slot_flip_registers -to [cells_named {u_decoder.u_window.g_slot*/g_row*/flips*}]] \
  "arbiter select to slot flips" \
    [list -from $grant_registers -to $slot_flip_registers] \
  "arbiter unit budget scan" \
    [list -from [get_ports -quiet {budget_*}] -to [cells_named {select_admitted*}]] \
  "arbiter unit select loop" \
    [list -from [cells_named {committed*}] -to [cells_named {committed*}]] \
  "deframer payload shift" \
    [list -to [cells_named {u_deframer/packed_bits*}]] \
  "enh_strobe to quantizer set loads" \
    [list -from [get_ports -quiet enh_strobe] -to [cells_named {u_tracker/*threshold*}]] \
]

# The SDC gives the lookup's marks inputs part of their earliest arrival from
# any start. OpenSTA crashes on the arrival of a hierarchical pin, so the
# arrival is read at the leaf pins behind each port, which see the same time
# while there are no wires.
set lookup_marks [get_pins -quiet {u_decoder.u_window.u_lookup/bank_row_marks*
  u_decoder.u_window.u_lookup/bank_column_marks*}]
set lookup_loads {}
set lookup_ports {}
foreach port_pin $lookup_marks {
  set net [get_nets -quiet [get_full_name $port_pin]]
  set loads [get_pins -quiet -of_objects $net -filter "is_hierarchical == 0"]
  if {[llength $loads] == 0} {
    puts "error: no leaf pin behind [get_full_name $port_pin]"
    exit 1
  }
  foreach load $loads {
    lappend lookup_loads $load
    lappend lookup_ports $port_pin
  }
}

set report_dir $::env(REPORTS_DIR)
set summary [open $report_dir/syn_paths_summary.txt w]
foreach corner $::env(CORNERS) {
  set report [open $report_dir/syn_paths_$corner.rpt w]
  close $report
  foreach {label selection} $paths {
    if {[llength [lindex $selection 1]] == 0 || [llength [lindex $selection end]] == 0} {
      puts $summary [format "%-3s %-36s no such cells" $corner $label]
      continue
    }
    set found [find_timing_paths -scenes $corner -path_delay max {*}$selection]
    if {[llength $found] == 0} {
      puts $summary [format "%-3s %-36s no path" $corner $label]
      continue
    }
    set path [lindex $found 0]
    puts $summary [format "%-3s %-36s %9.1f ps  %s -> %s" $corner $label \
      [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    report_checks -scenes $corner -path_delay max {*}$selection \
      -fields {fanout cap slew} -digits 1 >> $report_dir/syn_paths_$corner.rpt
  }

  # CROSSBAR INPUTS OF THE LOOKUP
  # The pin properties hold the earliest arrival over every start. Each corner
  # is timed in a run of its own, so they belong to this corner.
  set label "crossbar to lookup marks (min)"
  if {[llength $lookup_loads] == 0} {
    puts $summary [format "%-3s %-36s no such pins" $corner $label]
    continue
  }
  set earliest ""
  foreach pin $lookup_loads port_pin $lookup_ports {
    foreach edge {rise fall} {
      set arrival [get_property $pin arrival_min_$edge]
      if {![string is double -strict $arrival]} {
        puts "error: no $edge arrival at [get_full_name $pin]"
        exit 1
      }
      if {$earliest eq "" || $arrival < $earliest} {
        set earliest $arrival
        set earliest_pin $pin
        set earliest_port $port_pin
        set earliest_edge $edge
      }
    }
  }
  set path [lindex [find_timing_paths -scenes $corner -path_delay min \
    -${earliest_edge}_through $earliest_pin] 0]
  puts $summary [format "%-3s %-36s %9.1f ps earliest of %d pins  %s -> %s" $corner $label \
    $earliest [llength $lookup_loads] [get_full_name [get_property $path startpoint]] \
    [get_full_name $earliest_port]]
  report_checks -scenes $corner -path_delay min -${earliest_edge}_through $earliest_pin \
    -fields {fanout cap slew} -digits 1 >> $report_dir/syn_paths_$corner.rpt
}
close $summary
