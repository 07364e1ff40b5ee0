`verilator_config
// The scoreboard class is kept in the testbench package with the DPI imports
lint_off -rule DECLFILENAME -file "*dv/tb/cfec_tb_pkg.sv"
// DPI calls return outputs that not every caller reads
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*.sv"
