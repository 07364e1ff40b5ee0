rtl/checkers/cfec_clock_gate_checker.sv
rtl/checkers/cfec_ram_1p_checker.sv
rtl/checkers/cfec_ram_1r1w_checker.sv
rtl/checkers/cfec_synd_store_checker.sv
rtl/checkers/cfec_combiner_checker.sv
rtl/checkers/cfec_tracker_checker.sv
rtl/checkers/cfec_aligner_checker.sv
rtl/checkers/cfec_decoder_checker.sv
rtl/checkers/cfec_commit_arbiter_checker.sv
rtl/checkers/cfec_deframer_checker.sv
rtl/checkers/cfec_output_stage_checker.sv
rtl/checkers/cfec_regs_checker.sv
rtl/checkers/cfec_deskew_checker.sv
rtl/checkers/cfec_interleaver_checker.sv
rtl/checkers/cfec_engine_bank_checker.sv
rtl/checkers/cfec_window_checker.sv
rtl/checkers/cfec_sched_checker.sv
rtl/checkers/cfec_output_order_checker.sv
rtl/checkers/cfec_flip_order_checker.sv
