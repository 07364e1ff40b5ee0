`verilator_config

// Checkers see no reset, so each starts from a declared first-edge flag
lint_off -rule PROCASSINIT -file "*rtl/checkers/*"

// The package serves every unit, and each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*rtl/cfec_pkg.sv"

// The read tags of a candidate are checked by the bank checker and the bank
// test; the arbiter keeps its own slot count and does not read them
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cfec_candidate_if.sv" -match "*'tile'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cfec_candidate_if.sv" -match "*'read_slot'*"

// Each stage of a logarithmic shifter reads the one before it in the same
// array, which Verilator takes for a loop unless the array is split
split_var -module "cfec_deframer_shifter" -var "stages"
split_var -module "cfec_aligner_shift" -var "stage"
