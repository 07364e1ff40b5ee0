# N picks the build size (32 or 128)
N ?= 32

TEST_TOP := cfec_combiner_tb
TEST_NAME := combiner_n$(N)
TEST_DEFINES := CFEC_N=$(N)
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_cfg_if.sv \
	rtl/if/cfec_quant_if.sv \
	rtl/if/cfec_soft_if.sv \
	rtl/common/cfec_clock_gate.sv \
	rtl/front/cfec_tracker.sv \
	rtl/front/cfec_combiner.sv \
	rtl/checkers/cfec_clock_gate_checker.sv \
	rtl/checkers/cfec_combiner_checker.sv \
	rtl/checkers/cfec_tracker_checker.sv \
	dv/unit/combiner/combiner.vlt \
	dv/unit/combiner/cfec_front_reference.sv \
	dv/unit/combiner/cfec_combiner_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
