# N picks the build size (32 or 128)
N ?= 32

TEST_TOP := cfec_interleaver_tb
TEST_NAME := interleaver_n$(N)
TEST_DEFINES := CFEC_N=$(N)
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_cfg_if.sv \
	rtl/if/cfec_deskew_if.sv \
	rtl/if/cfec_fill_if.sv \
	rtl/front/cfec_interleaver_select.sv \
	rtl/front/cfec_interleaver.sv \
	rtl/checkers/cfec_interleaver_checker.sv \
	dv/unit/interleaver/interleaver.vlt \
	dv/unit/interleaver/cfec_interleaver_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
