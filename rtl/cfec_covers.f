rtl/checkers/cfec_cover_top.sv
rtl/checkers/cfec_cover_tracker.sv
rtl/checkers/cfec_cover_combiner.sv
rtl/checkers/cfec_cover_aligner.sv
rtl/checkers/cfec_cover_deskew.sv
rtl/checkers/cfec_cover_interleaver.sv
rtl/checkers/cfec_cover_sched.sv
rtl/checkers/cfec_cover_commit_arbiter.sv
rtl/checkers/cfec_cover_engine_bank.sv
rtl/checkers/cfec_cover_output_stage.sv
rtl/checkers/cfec_cover_deframer.sv
rtl/checkers/cfec_cover_regs.sv
