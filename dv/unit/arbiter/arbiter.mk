# N selects the build size (32 or 128)
N ?= 32

TEST_TOP := cfec_commit_arbiter_tb
TEST_NAME := arbiter_n$(N)
TEST_DEFINES := CFEC_N=$(N)
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_issue_if.sv \
	rtl/if/cfec_candidate_if.sv \
	rtl/if/cfec_flip_if.sv \
	rtl/if/cfec_commit_if.sv \
	rtl/decoder/cfec_arbiter_flip_decode.sv \
	rtl/decoder/cfec_arbiter_stale_route.sv \
	rtl/decoder/cfec_arbiter_budget_lane.sv \
	rtl/decoder/cfec_arbiter_prefix_count.sv \
	rtl/decoder/cfec_arbiter_budget.sv \
	rtl/decoder/cfec_arbiter_commit_ports.sv \
	rtl/decoder/cfec_arbiter_stale_lanes.sv \
	rtl/decoder/cfec_arbiter_popcount.sv \
	rtl/decoder/cfec_arbiter_check_stage.sv \
	rtl/decoder/cfec_arbiter_budget_stage.sv \
	rtl/decoder/cfec_arbiter_select_stage.sv \
	rtl/decoder/cfec_commit_arbiter.sv \
	rtl/checkers/cfec_commit_arbiter_checker.sv \
	dv/unit/arbiter/arbiter.vlt \
	dv/unit/arbiter/cfec_arbiter_reference.sv \
	dv/unit/arbiter/cfec_commit_arbiter_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
