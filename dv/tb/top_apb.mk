# The top-level testbench with cfec_top_apb_traffic bound in, which adds APB
# traffic while the stream runs (options +apb_from and so on)
N ?= 32
override TEST_NAME := top_apb_n$(N)
override TEST_SV := -f rtl/cfec_$(if $(filter 128,$(N)),full,reduced).f -f rtl/cfec_checkers.f \
	dv/tb/top.vlt \
	dv/tb/cfec_tb_pkg.sv \
	dv/tb/cfec_top_tb.sv \
	dv/tb/cfec_top_apb_traffic.sv \
	$(if $(filter 128,$(N)),,-f rtl/cfec_covers.f)

include $(dir $(lastword $(MAKEFILE_LIST)))top.mk
