# N picks the build size (32 or 128)
N ?= 32

TEST_TOP := cfec_deskew_tb
TEST_NAME := deskew_n$(N)
TEST_DEFINES := CFEC_N=$(N)
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_cfg_if.sv \
	rtl/if/cfec_lane_if.sv \
	rtl/if/cfec_deskew_if.sv \
	rtl/common/cfec_ram_1r1w.sv \
	rtl/front/cfec_deskew_lane.sv \
	rtl/front/cfec_deskew_remap.sv \
	rtl/front/cfec_deskew_read.sv \
	rtl/front/cfec_deskew.sv \
	rtl/checkers/cfec_ram_1r1w_checker.sv \
	rtl/checkers/cfec_deskew_checker.sv \
	dv/unit/deskew/deskew.vlt \
	dv/unit/deskew/cfec_deskew_tb.sv
# PLUSARGS adds testbench options, such as +random_threshold
TEST_PLUSARGS := $(PLUSARGS)

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
