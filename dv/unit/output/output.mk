# N selects the build size (32 or 128)
N ?= 32

TEST_TOP := cfec_output_tb
TEST_NAME := output_n$(N)
TEST_DEFINES := CFEC_N=$(N)
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_drain_if.sv \
	rtl/if/cfec_block_if.sv \
	rtl/if/cfec_axis_if.sv \
	rtl/if/cfec_status_if.sv \
	rtl/common/cfec_ram_1r1w.sv \
	rtl/output/cfec_deframer_shifter.sv \
	rtl/output/cfec_deframer.sv \
	rtl/output/cfec_output_stage.sv \
	rtl/checkers/cfec_ram_1r1w_checker.sv \
	rtl/checkers/cfec_deframer_checker.sv \
	rtl/checkers/cfec_output_stage_checker.sv \
	rtl/checkers/cfec_output_order_checker.sv \
	dv/unit/output/output.vlt \
	dv/unit/output/cfec_output_reference.sv \
	dv/unit/output/cfec_output_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
