TEST_TOP := cfec_flip_order_tb
TEST_NAME := flip_order_n16
TEST_DEFINES := CFEC_N=16
TEST_SV := -f formal/cfec_arbiter_proof.f \
	dv/unit/arbiter/arbiter.vlt \
	dv/unit/arbiter/flip_order.vlt \
	dv/unit/arbiter/cfec_flip_order_tb.sv

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
