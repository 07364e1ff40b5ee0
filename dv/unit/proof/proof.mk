TEST_TOP := cfec_proof_tb
TEST_SV := -f rtl/cfec_proof.f \
	-f rtl/cfec_checkers_proof.f \
	dv/unit/proof/proof.vlt \
	dv/unit/proof/cfec_proof_tb.sv

TEST_NAME := proof_n8
CYCLES ?= 40000
TEST_PLUSARGS := +cycles=$(CYCLES)

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
