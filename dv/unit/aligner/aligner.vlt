`verilator_config

// The testbench drives the whole configuration, and the aligner reads only
// part of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// The reference and the stimulus compute in int and narrow on purpose, and
// class members set from outside look undriven
lint_off -rule WIDTHEXPAND -file "*dv/unit/aligner/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/aligner/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/aligner/*"
lint_off -rule UNDRIVEN -file "*dv/unit/aligner/*"

// The reference package lives in a file named after its class
lint_off -rule DECLFILENAME -file "*dv/unit/aligner/cfec_aligner_reference.sv"
