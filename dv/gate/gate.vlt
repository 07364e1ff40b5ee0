`verilator_config
// The netlist and the cell and macro models are not held to the lint rules,
// and the cells' specify blocks carry no timing in a zero-delay run
lint_off -file "*.v"
lint_off -rule SPECIFYIGN -file "*.v"
lint_off -file "*dv/gate/cfec_gate_seq_cells.sv"

// Only the decoder probes, which a netlist build leaves out, use this start
lint_off -rule UNUSEDPARAM -file "*dv/tb/cfec_top_tb.sv" -match "*ACTIVITY_START_FRAMES*"
