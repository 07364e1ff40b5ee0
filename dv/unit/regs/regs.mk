TEST_TOP := cfec_regs_tb
TEST_NAME := regs
TEST_DEFINES := CFEC_N=128
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_cfg_if.sv \
	rtl/if/cfec_status_if.sv \
	rtl/control/cfec_regs_counter.sv \
	rtl/control/cfec_regs.sv \
	rtl/checkers/cfec_regs_checker.sv \
	dv/unit/regs/regs.vlt \
	dv/tb/cfec_apb_driver.sv \
	dv/unit/regs/cfec_regs_tb.sv
# PLUSARGS adds testbench options, such as +read_pwdata
TEST_PLUSARGS := $(PLUSARGS)

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
