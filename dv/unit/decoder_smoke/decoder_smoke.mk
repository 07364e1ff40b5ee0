TEST_TOP := cfec_decoder_smoke_tb

# N picks the build size (32 or 128), ERRORS the weak errors per block
N ?= 32
ERRORS ?= 0
BLOCKS ?= 40
GATE ?= 1
TEST_NAME := decoder_smoke_n$(N)
TEST_BUILD_LIST := $(if $(filter 128,$(N)),rtl/cfec_full.f,rtl/cfec_reduced.f)
TEST_SV := -f $(TEST_BUILD_LIST) \
	-f rtl/cfec_checkers.f \
	dv/unit/decoder/decoder.vlt \
	dv/unit/decoder_smoke/cfec_decoder_smoke_tb.sv
TEST_C := dv/unit/decoder_smoke/cfec_braid_encoder.c
TEST_PLUSARGS := +errors=$(ERRORS) +blocks=$(BLOCKS) +gate=$(GATE)

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
