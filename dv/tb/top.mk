# CASE names a file in dv/tests/cases, N the build size (32 or 128)
CASE ?= qpsk_noiseless_n32
N ?= 32

ifeq ($(N),128)
BUILD_LIST := rtl/cfec_full.f
else
BUILD_LIST := rtl/cfec_reduced.f
endif

TEST_TOP := cfec_top_tb
TEST_NAME := top_n$(N)$(if $(TOP_SV),_stub)
TEST_SV := $(if $(TOP_SV),+define+CFEC_N=$(N) rtl/cfec_pkg.sv $(TOP_SV),-f $(BUILD_LIST) -f rtl/cfec_checkers.f) \
	dv/tb/top.vlt \
	dv/tb/cfec_tb_pkg.sv \
	dv/tb/cfec_apb_driver.sv \
	dv/tb/cfec_top_tb.sv \
	dv/tb/cfec_top_apb_traffic.sv
TEST_C := dv/model/cfec_code.c \
	dv/model/cfec_decoder_model.c \
	dv/model/cfec_front_model.c \
	dv/model/cfec_channel.c \
	dv/model/cfec_output_model.c \
	dv/model/cfec_chain.c \
	dv/model/cfec_dpi.c
TEST_CFLAGS := -std=gnu11
# PLUSARGS adds testbench options of a test, such as +gap_apply=4
TEST_PLUSARGS := +case=dv/tests/cases/$(CASE).case $(PLUSARGS)

include $(dir $(lastword $(MAKEFILE_LIST)))../verilator.mk
