`verilator_config

// Checkers see no reset, so each starts from a declared first-edge flag
lint_off -rule PROCASSINIT -file "*rtl/checkers/*"

// The package serves every unit, and each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/cfec_pkg.sv"
