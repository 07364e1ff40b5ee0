`verilator_config
// The status interface carries signals of other units that this bench leaves idle
lint_off -rule UNDRIVEN -file "*rtl/if/cfec_status_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cfec_status_if.sv"
// The reference package and the bench keep models whose fields are not all read
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/output/*"
// Monitors keep running totals with blocking updates in their clocked blocks
lint_off -rule BLKSEQ -file "*dv/unit/output/*"
// Both reference classes live in one package file
lint_off -rule DECLFILENAME -file "*dv/unit/output/cfec_output_reference.sv"
