`verilator_config

// The interleaver takes its layout from the deskew, so the testbench leaves
// most of the configuration alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
