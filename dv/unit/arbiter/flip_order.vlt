`verilator_config

// The proof harness ties off the store outputs that the flip order does not
// need, and its reset assumption reads a flag set from its declared value
lint_off -rule UNUSEDSIGNAL -file "*formal/cfec_arbiter_harness.sv"
lint_off -rule PROCASSINIT -file "*formal/cfec_arbiter_harness.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/decoder/cfec_synd_store.sv"
