`verilator_config
// The netlist and the cell and macro models are not held to the lint rules,
// and the cells' specify blocks carry no timing in a zero-delay run
lint_off -file "*.v"
lint_off -rule SPECIFYIGN -file "*.v"
lint_off -file "*dv/gate/cfec_gate_seq_cells.sv"

// Only the decoder probes, which a netlist build leaves out, use this start
lint_off -rule UNUSEDPARAM -file "*dv/tb/cfec_top_tb.sv" -match "*ACTIVITY_START_FRAMES*"

// Each repeated unit of the netlist is built once instead of inlined in
// every copy, which took the reduced top past 6 GB in Verilator
no_inline -module "cfec_synd_store_entry"
no_inline -module "cfec_synd_store_slot"
no_inline -module "cfec_window_flip_row"
no_inline -module "cfec_window_slot"
no_inline -module "cfec_window_select*"
no_inline -module "cfec_ram_1p"
no_inline -module "cfec_arbiter_commit_ports*"
no_inline -module "cfec_bdd_engine"
