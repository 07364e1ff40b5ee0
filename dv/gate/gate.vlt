`verilator_config
// The netlist and the cell and macro models are not held to the lint rules,
// and the cells' specify blocks carry no timing in a zero-delay run
lint_off -file "*.v"
lint_off -rule SPECIFYIGN -file "*.v"
lint_off -file "*dv/gate/cfec_gate_seq_cells.sv"
