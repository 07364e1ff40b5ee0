# GATE_TOP names the synthesized top, GATE_NETLIST its netlist from make synth
SHELL := /bin/bash
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

GATE_TOP ?= cfec_top
GATE_NETLIST ?= build/syn/reduced_$(GATE_TOP)/results/asap7/reduced_$(GATE_TOP)/base/1_2_yosys.v
GATE_CASE ?= qpsk_noisy_n32
GATE_SEED ?= 2
GATE_DIR := build/gate/$(GATE_TOP)
X_TB := cfec_gate_$(patsubst cfec_%,%,$(GATE_TOP))_x_tb
X_LOG := $(GATE_DIR)/x_check.log
TEST_LOG := $(GATE_DIR)/top_test.log
CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

require = @command -v $(1) >/dev/null || { echo "error: $(1) not found on PATH" >&2; exit 1; }

.PHONY: gate gate-x gate-test inputs FORCE

# Only the top has a top-level test
gate: gate-x $(if $(filter cfec_top,$(GATE_TOP)),gate-test)

inputs:
	@test -f $(GATE_NETLIST) || { echo "error: no netlist at $(GATE_NETLIST)," \
		"run make synth SYN_BUILD=reduced SYN_TOP=$(GATE_TOP) or set GATE_NETLIST" >&2; exit 1; }
	@test -d $(CELL_DIR) || { echo "error: no ASAP7 cell models in $(CELL_DIR)" >&2; exit 1; }
	@test -f dv/gate/$(X_TB).sv || { echo "error: no reset testbench dv/gate/$(X_TB).sv" >&2; exit 1; }

# RESET FROM X
# Icarus runs the platform's own cell models, so every flop starts at X.
gate-x: inputs
	$(call require,iverilog)
	@mkdir -p $(GATE_DIR)
	iverilog -g2012 -DCFEC_N=32 -s $(X_TB) -o $(GATE_DIR)/x_check.vvp \
		-c dv/gate/cells_icarus.f -f rtl/cfec_macros.f rtl/cfec_pkg.sv $(GATE_NETLIST) \
		dv/gate/$(X_TB).sv 2>&1 | tee $(GATE_DIR)/x_build.log; test $${PIPESTATUS[0]} -eq 0
	vvp -n $(GATE_DIR)/x_check.vvp 2>&1 | tee $(X_LOG); test $${PIPESTATUS[0]} -eq 0
	@grep -q "^PASS" $(X_LOG) || { echo "error: the reset run did not pass" >&2; exit 1; }

FORCE:

# SIMPLE GATES
# Yosys flattens every cell into the assignments and flops of its function
# and keeps the design's own modules. Verilator took over 48 minutes and 8 GB
# on the netlist of cell instances, because it inlines each one.
GATE_SIMPLE := $(GATE_DIR)/simple_gates.v
GATE_SOURCE := $(GATE_DIR)/netlist_path.txt

# A netlist from another path remakes the simple gates even when it is older
$(GATE_SOURCE): FORCE
	@mkdir -p $(GATE_DIR)
	@echo "$(abspath $(GATE_NETLIST))" | cmp -s - $@ || echo "$(abspath $(GATE_NETLIST))" > $@

$(GATE_SIMPLE): $(GATE_NETLIST) $(GATE_SOURCE) dv/gate/gate_simple.tcl dv/gate/cfec_gate_seq_cells.sv | inputs
	$(call require,yosys)
	@mkdir -p $(GATE_DIR)
	GATE_NETLIST=$(GATE_NETLIST) CELL_DIR=$(CELL_DIR) SEQ_CELLS=dv/gate/cfec_gate_seq_cells.sv \
		GATE_SIMPLE=$@.tmp yosys -q -l $(GATE_DIR)/simple_gates.log -c dv/gate/gate_simple.tcl
	mv $@.tmp $@

# TOP-LEVEL TEST
# The testbench of the RTL top runs the netlist in its place. CFEC_GATE leaves
# out the probes that read decoder counters through the hierarchy. The model
# is compiled at -O0, because at -O2 its C++ takes about seven minutes per
# 20,000 cells on two jobs, against about one minute.
# Gate and DFG merging are turned off, because they fold the crossbar's wide
# OR trees into single expressions on which gcc took over 8 GB at -O0.
gate-test: inputs $(GATE_SIMPLE)
	$(MAKE) --no-print-directory -f dv/tb/top.mk run N=32 CASE=$(GATE_CASE) SEED=$(GATE_SEED) \
		COVERAGE=0 TEST_NAME=gate_$(GATE_TOP) TEST_DEFINES=CFEC_GATE TEST_FLAGS="dv/gate/gate.vlt -fno-gate -fno-dfg" \
		TEST_OPT=-O0 \
		TOP_SV="dv/gate/cfec_gate_seq_cells.sv -f rtl/cfec_macros.f $(abspath $(GATE_SIMPLE))" \
		2>&1 | tee $(TEST_LOG); test $${PIPESTATUS[0]} -eq 0
	@grep -q "^PASS" $(TEST_LOG) || { echo "error: the top-level test did not pass" >&2; exit 1; }
