TEST_TOP := cfec_proof_tb
TEST_SV := -f rtl/cfec_proof.f \
	rtl/checkers/cfec_ram_1p_checker.sv \
	rtl/checkers/cfec_ram_1r1w_checker.sv \
	rtl/checkers/cfec_clock_gate_checker.sv \
	rtl/checkers/cfec_window_checker.sv \
	formal/cfec_proof_checker.sv \
	dv/unit/proof/proof.vlt \
	dv/unit/proof/cfec_proof_tb.sv

TEST_NAME := proof_n8
CYCLES ?= 40000
TEST_PLUSARGS := +cycles=$(CYCLES)

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
