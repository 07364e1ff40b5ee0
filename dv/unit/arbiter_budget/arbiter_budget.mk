TEST_TOP := cfec_arbiter_budget_tb
TEST_NAME := arbiter_budget
TEST_DEFINES := CFEC_N=128
TEST_SV := rtl/cfec_pkg.sv \
	rtl/decoder/cfec_arbiter_budget_lane.sv \
	rtl/decoder/cfec_arbiter_prefix_count.sv \
	rtl/decoder/cfec_arbiter_budget.sv \
	dv/unit/arbiter_budget/cfec_arbiter_budget_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
