TEST_TOP := cfec_ram_tb
# No unit with bound covers is part of this testbench
TEST_COVERS :=
TEST_SV := rtl/checkers/cfec_ram_1p_checker.sv \
	rtl/checkers/cfec_ram_1r1w_checker.sv \
	rtl/checkers/cfec_clock_gate_checker.sv \
	rtl/common/cfec_ram_1p.sv \
	rtl/common/cfec_ram_1r1w.sv \
	rtl/common/cfec_clock_gate.sv \
	dv/unit/ram/cfec_ram_1p_exerciser.sv \
	dv/unit/ram/cfec_ram_1r1w_exerciser.sv \
	dv/unit/ram/cfec_clock_gate_exerciser.sv \
	dv/unit/ram/cfec_ram_tb.sv

# VIEW=macros builds the synthesis view on the macro and clock gate models
ifeq ($(VIEW),macros)
TEST_NAME := ram_macros
TEST_DEFINES := SYNTHESIS
TEST_SV += -f rtl/cfec_macros.f dv/unit/ram/ICGx1_ASAP7_75t_R.sv
else
TEST_NAME := ram
endif

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
