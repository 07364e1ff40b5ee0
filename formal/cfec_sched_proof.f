+define+CFEC_N=32
rtl/cfec_pkg.sv
rtl/if/cfec_fill_if.sv
rtl/if/cfec_cfg_if.sv
rtl/if/cfec_issue_if.sv
rtl/if/cfec_store_ctrl_if.sv
rtl/if/cfec_commit_if.sv
rtl/if/cfec_window_ctrl_if.sv
rtl/if/cfec_block_if.sv
rtl/decoder/cfec_sched.sv
rtl/checkers/cfec_sched_checker.sv
formal/cfec_sched_harness.sv
