# N picks the build size (32 or 128)
N ?= 32

TEST_TOP := cfec_aligner_tb
TEST_NAME := aligner_n$(N)
TEST_DEFINES := CFEC_N=$(N)
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_cfg_if.sv \
	rtl/if/cfec_soft_if.sv \
	rtl/if/cfec_lane_if.sv \
	rtl/common/cfec_clock_gate.sv \
	rtl/front/cfec_aligner_offset.sv \
	rtl/front/cfec_aligner_shift.sv \
	rtl/front/cfec_aligner.sv \
	rtl/checkers/cfec_clock_gate_checker.sv \
	rtl/checkers/cfec_aligner_checker.sv \
	dv/unit/aligner/aligner.vlt \
	dv/unit/aligner/cfec_aligner_reference.sv \
	dv/unit/aligner/cfec_aligner_tb.sv
# PLUSARGS adds testbench options, such as +apply
TEST_PLUSARGS := $(PLUSARGS)

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
