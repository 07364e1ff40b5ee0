`verilator_config

// The deskew reads only part of the configuration and of the lane interface
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// Class members and the monitor's counters are set from procedures, and the
// model computes in int and narrows on purpose
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/deskew/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/deskew/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/deskew/*"
lint_off -rule BLKSEQ -file "*dv/unit/deskew/*"

// The run record class lives in the testbench file
lint_off -rule DECLFILENAME -file "*dv/unit/deskew/cfec_deskew_tb.sv"
