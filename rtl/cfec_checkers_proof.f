rtl/checkers/cfec_clock_gate_checker.sv
rtl/checkers/cfec_ram_1p_checker.sv
rtl/checkers/cfec_ram_1r1w_checker.sv
rtl/checkers/cfec_synd_store_checker.sv
formal/cfec_proof_checker.sv
