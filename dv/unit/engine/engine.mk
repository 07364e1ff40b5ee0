# UNIT picks the testbench (engine or bank) and N the build size (32 or 128)
UNIT ?= engine
N ?= 32

ifeq ($(UNIT),bank)
TEST_TOP := cfec_engine_bank_tb
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_issue_if.sv \
	rtl/if/cfec_rel_if.sv \
	rtl/if/cfec_candidate_if.sv \
	rtl/common/cfec_clock_gate.sv \
	rtl/decoder/cfec_gf_pkg.sv \
	rtl/decoder/cfec_bdd_engine.sv \
	rtl/decoder/cfec_engine_bank.sv \
	rtl/checkers/cfec_clock_gate_checker.sv \
	rtl/checkers/cfec_engine_bank_checker.sv \
	dv/unit/engine/engine.vlt \
	dv/unit/engine/cfec_engine_bank_tb.sv
else
TEST_TOP := cfec_bdd_engine_tb
TEST_SV := rtl/cfec_pkg.sv \
	rtl/decoder/cfec_gf_pkg.sv \
	rtl/decoder/cfec_bdd_engine.sv \
	dv/unit/engine/engine.vlt \
	dv/unit/engine/cfec_bdd_engine_tb.sv
endif

TEST_NAME := $(UNIT)_n$(N)
TEST_DEFINES := CFEC_N=$(N)
TEST_C := dv/unit/engine/cfec_engine_ref.c

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
