`verilator_config

// Read only while a build has no top module. Every unit is then a root, so
// there are several roots and interface signals lack a driver or a load.
lint_off -rule MULTITOP
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
