TEST_TOP := cfec_decoder_tb

# N picks the build size, 32 or 128
N ?= 32
CASE ?= errors
TEST_NAME := decoder_n$(N)
TEST_BUILD_LIST := $(if $(filter 128,$(N)),rtl/cfec_full.f,rtl/cfec_reduced.f)
TEST_SV := -f $(TEST_BUILD_LIST) \
	-f rtl/cfec_checkers.f \
	dv/unit/decoder/decoder.vlt \
	dv/unit/decoder/cfec_decoder_tb.sv
TEST_C := dv/model/cfec_code.c \
	dv/model/cfec_decoder_model.c \
	dv/unit/decoder/cfec_decoder_dpi.c
TEST_CFLAGS = -I$(REPO_ROOT)/dv/model
TEST_PLUSARGS := +case=$(CASE)

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
