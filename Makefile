SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILDS := full reduced proof

# TOP MODULES
# While a build has no top, every unit is a root. Lint then allows several
# roots and interface signals without a driver or a load.
TOP_full := cfec_top
TOP_reduced := cfec_top
TOP_proof :=
NO_TOP_VERILATOR := rtl/lint/no_top.vlt
NO_TOP_SLANG := --allow-toplevel-iface-ports

# PLATFORM
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_LIBS := $(wildcard $(PLATFORM_LIBS)/fakeram7_*.lib $(PLATFORM_LIBS)/fakeregfile_*.lib) \
	$(PLATFORM_LIBS)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# Loops over the alignment offsets and the engine lanes unroll past the
# default limit of read_slang (4,000 steps). Synthesis needs the same limit.
SLANG_UNROLL_LIMIT := 1000000

# Zero runs one test or build per core
CORES := $(shell nproc)
TEST_JOBS ?= 0
TEST_MEMORY ?= 0
TEST_TIMEOUT ?= 900
TESTS ?=

# The full-size decoder smoke case needs a model of its own, which costs a
# third of the full-size build time, so make test-full runs it apart from CI
TESTS_FULL_ONLY := decoder_smoke_errors_n128

# The full-size decoder's own model takes about 1,400 CPU seconds to build,
# which on fewer than four cores puts CI near its time limit. There the five
# decoder cases at N = 128 go to make test-full as well, and the top-level
# cases at N = 128 still check the same decoder against the model.
ifeq ($(shell test $(CORES) -lt 4 && echo few),few)
TESTS_FULL_ONLY += decoder_noiseless_n128 decoder_errors_n128 decoder_review_n128 \
	decoder_reset_n128 decoder_long_n128
endif

require = @command -v $(1) >/dev/null || { echo "error: $(1) not found on PATH" >&2; exit 1; }

.PHONY: help lint elab test test-full clean synth gate pnr formal coverage mutants sweep \
	$(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint       Verilator -Wall and slang on the full, reduced and proof builds"
	@echo "make elab       Yosys elaboration of the full, reduced and proof builds, failing on latches, loops and bad drivers"
	@echo "make test       every test in dv/tests.list but the full-only ones, with coverage below full size (TESTS=\"names\" runs a subset)"
	@echo "make test-full  the full-size cases kept out of make test and CI"
	@echo "make synth      synthesis and timing of SYN_TOP in SYN_BUILD (default full cfec_top)"
	@echo "make gate       reset from X in Icarus and one top-level test on the synthesized netlist of GATE_TOP (default cfec_top, reduced)"
	@echo "make pnr        layout of the reduced build unit by unit (PNR_TOPS) in the OpenROAD flow"
	@echo "make formal     SymbiYosys proofs"
	@echo "make coverage   line, branch and cover-point coverage of the last make test"
	@echo "make mutants    mutant runs against their tests"
	@echo "make sweep      decoder threshold sweep of the C model, report in build/sweep"
	@echo "make clean      remove build/"

# LINT
# The proof build holds the window and the store only, so it binds only their checkers
CHECKERS_full := rtl/cfec_checkers.f
CHECKERS_reduced := rtl/cfec_checkers.f
CHECKERS_proof := rtl/cfec_checkers_proof.f

lint:
	@$(MAKE) --no-print-directory -j $(CORES) --output-sync=target $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(call require,verilator)
	$(call require,slang)
	verilator --lint-only --quiet -Wall $(if $(TOP_$*),--top-module $(TOP_$*),$(NO_TOP_VERILATOR)) \
		-f rtl/cfec_$*.f -f $(CHECKERS_$*) rtl/lint/cfec.vlt
	slang -q -Werror -f rtl/lint/slang.f $(if $(TOP_$*),--top $(TOP_$*),$(NO_TOP_SLANG)) \
		-f rtl/cfec_$*.f -f $(CHECKERS_$*)

# ELABORATION
# The full build takes about ten minutes and 6 GB, so it is started first.
ELAB_BUILDS := full reduced proof
elab:
	@$(MAKE) --no-print-directory -j $(CORES) --output-sync=target $(addprefix elab-,$(ELAB_BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	$(call require,yosys)
	@test -d $(PLATFORM_LIBS) || { echo "error: no ASAP7 platform in FLOW_HOME=$(FLOW_HOME)" >&2; exit 1; }
	@mkdir -p build/elab
	@echo "yosys elaboration of the $* build, log build/elab/$*.log"
	@yosys -q -l build/elab/$*.log -p "$(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);) \
		read_slang -D SYNTHESIS --unroll-limit $(SLANG_UNROLL_LIMIT) -f rtl/cfec_$*.f $(if $(TOP_$*),--top $(TOP_$*),$(NO_TOP_SLANG)); \
		script scripts/elab.ys"

# TESTS
test:
	$(call require,python3)
	python3 scripts/run_tests.py dv/tests.list --jobs $(TEST_JOBS) --memory $(TEST_MEMORY) \
		--timeout $(TEST_TIMEOUT) $(if $(TESTS),--only "$(TESTS)",--skip "$(TESTS_FULL_ONLY)")

test-full:
	$(call require,python3)
	python3 scripts/run_tests.py dv/tests.list --jobs $(TEST_JOBS) --memory $(TEST_MEMORY) \
		--timeout $(TEST_TIMEOUT) --only "$(TESTS_FULL_ONLY)"

# SYNTHESIS
SYN_BUILD ?= full
SYN_TOP ?= cfec_top

synth:
	FLOW_HOME=$(FLOW_HOME) bash syn/run_synth.sh $(SYN_BUILD) $(SYN_TOP)

# GATE LEVEL
gate:
	$(MAKE) --no-print-directory -k -f dv/gate/gate.mk FLOW_HOME=$(FLOW_HOME) gate

# LAYOUT
# Units of the reduced build that make pnr lays out one by one. The window, the
# syndrome store and the commit arbiter are past 40,000 cells, so the window
# and the store go as their slots, the crossbar, the store's bypass, the
# window's RAM wrappers and the blocks of their own logic, and the arbiter as
# its pipeline stages.
PNR_TOPS ?= cfec_engine_bank cfec_window_slot cfec_window_xbar cfec_ram_1p cfec_ram_1r1w \
	cfec_window_fill cfec_window_drain cfec_window_lookup cfec_synd_store_fill cfec_synd_store_decode cfec_synd_store_read \
	cfec_synd_store_slot cfec_synd_store_bypass cfec_arbiter_check_stage cfec_arbiter_budget_stage \
	cfec_arbiter_select_stage cfec_sched cfec_combiner cfec_tracker cfec_aligner cfec_deskew \
	cfec_interleaver cfec_deframer cfec_output_stage cfec_regs
export PNR_TOPS

# SCRIPTED TARGETS
pnr formal coverage mutants:
	@test -f scripts/$@.sh || { echo "error: make $@ needs scripts/$@.sh, which does not exist yet" >&2; exit 1; }
	bash scripts/$@.sh

sweep:
	$(MAKE) --no-print-directory -f dv/model/sweep.mk sweep

clean:
	rm -rf build
