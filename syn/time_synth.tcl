# NETLIST
set results $::env(RESULTS_DIR)
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}
read_verilog $results/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $results/1_synth.sdc

# REPORTS
set ::env(TIMING_STAGE) synth
source [file dirname [info script]]/report_timing.tcl
source [file dirname [info script]]/report_paths.tcl
