TEST_TOP := cfec_window_tb
TEST_SV := rtl/cfec_pkg.sv \
	rtl/if/cfec_fill_if.sv \
	rtl/if/cfec_window_ctrl_if.sv \
	rtl/if/cfec_issue_if.sv \
	rtl/if/cfec_rel_if.sv \
	rtl/if/cfec_flip_if.sv \
	rtl/if/cfec_drain_if.sv \
	rtl/common/cfec_ram_1p.sv \
	rtl/common/cfec_ram_1r1w.sv \
	rtl/common/cfec_clock_gate.sv \
	rtl/decoder/cfec_window_select.sv \
	rtl/decoder/cfec_window_flip_row.sv \
	rtl/decoder/cfec_window_slot.sv \
	rtl/decoder/cfec_window_xbar.sv \
	rtl/decoder/cfec_window_fill.sv \
	rtl/decoder/cfec_window_drain.sv \
	rtl/decoder/cfec_window_lookup.sv \
	rtl/decoder/cfec_window.sv \
	-f rtl/cfec_checkers.f \
	dv/unit/window/window.vlt \
	dv/unit/window/cfec_window_tb.sv

# N picks the build size, 32 or 128
N ?= 32
TEST_NAME := window_n$(N)
TEST_DEFINES := CFEC_N=$(N)

include $(dir $(lastword $(MAKEFILE_LIST)))../../verilator.mk
