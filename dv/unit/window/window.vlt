`verilator_config

// The window reads only part of the shared interfaces, the rest belongs to
// units that this testbench leaves out
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
