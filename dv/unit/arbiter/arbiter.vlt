`verilator_config

// The arbiter reads only part of the shared interfaces, the rest belongs to
// units that this testbench leaves out
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/arbiter/*"
// The testbench sets the stimulus mix of the reference class between phases
lint_off -rule UNDRIVEN -file "*dv/unit/arbiter/cfec_arbiter_reference.sv"
lint_off -rule DECLFILENAME -file "*dv/unit/arbiter/cfec_arbiter_reference.sv"
