`verilator_config

// The testbench drives the whole configuration, and the combiners and the
// tracker read only part of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// The reference and the stimulus compute in int and longint and narrow on
// purpose, and class members set from outside look undriven
lint_off -rule WIDTHEXPAND -file "*dv/unit/combiner/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/combiner/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/combiner/*"
lint_off -rule UNDRIVEN -file "*dv/unit/combiner/*"

// The reference package lives in a file named after its class
lint_off -rule DECLFILENAME -file "*dv/unit/combiner/cfec_front_reference.sv"
