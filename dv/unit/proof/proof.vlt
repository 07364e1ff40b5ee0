`verilator_config

// The harness drives every field of the shared interfaces, and the window and
// store read only part of them
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// The unit outputs of the harness belong to the window and store tests, and
// this testbench only checks the invariant
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/proof/cfec_proof_tb.sv"
