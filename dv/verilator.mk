REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
TEST_MAKEFILE := $(abspath $(firstword $(MAKEFILE_LIST)))

# SETTINGS
# The including makefile sets TEST_NAME, TEST_TOP and TEST_SV (files and -f
# lists) and may set TEST_C, TEST_DEFINES, TEST_CFLAGS, TEST_FLAGS, TEST_OPT,
# TEST_COVERS and TEST_PLUSARGS. SEED comes from the command line.
SEED ?= 1
VERILATOR_JOBS ?= 2

# C++ OPTIMIZATION
# The constructors and initial blocks of a model (TEST_OPT_SLOW) run once but
# cost gcc eight times longer at -O2 than at -O0. The evaluation code
# (TEST_OPT) stays at -O1, because at -O0 the tests run eight times longer.
# OUTPUT_GROUPS joins the generated files into that many compile units, so a
# full-size model compiles on every core it is given.
TEST_OPT ?= -O1
TEST_OPT_SLOW ?= -O0
OUTPUT_GROUPS ?= 16
MODEL_OPT := OPT_FAST=$(TEST_OPT) OPT_SLOW=$(TEST_OPT_SLOW) OPT_GLOBAL=-O2

# COVERAGE
# Every build carries line and cover-point coverage and the bound cover
# modules, so make test writes the databases that make coverage merges. Each
# run writes its database to COVERAGE_FILE. COVERAGE=0 builds without them in
# a folder of its own.
# Full-size models build without it, because their instrumented C++ takes
# over an hour to compile.
ifeq ($(N),128)
COVERAGE ?= 0
endif
COVERAGE ?= 1
TEST_COVERS ?= rtl/cfec_covers.f
ifeq ($(COVERAGE),1)
BUILD_DIR := $(REPO_ROOT)/build/$(TEST_NAME)
COVERAGE_FILE ?= $(BUILD_DIR)/coverage.dat
TEST_FLAGS += --coverage-line --coverage-user dv/coverage.vlt
TEST_SV += $(addprefix -f ,$(TEST_COVERS))
TEST_PLUSARGS += +verilator+coverage+file+$(abspath $(COVERAGE_FILE))
else
BUILD_DIR := $(REPO_ROOT)/build/plain/$(TEST_NAME)
endif
TEST_BINARY := $(BUILD_DIR)/V$(TEST_TOP)

VERILATOR_FLAGS := --cc --exe --main --timing --assert -Wall -j 2 \
	--output-groups $(OUTPUT_GROUPS) \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	--top-module $(TEST_TOP) --Mdir $(BUILD_DIR) \
	$(addprefix +define+,$(TEST_DEFINES)) $(TEST_FLAGS) \
	rtl/lint/cfec.vlt

# ccache keeps the Verilator runtime and the model files that a change leaves
# alone, which every other build and every mutant copy can reuse. The base
# folder makes paths inside a mutant copy hit the same entries.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(REPO_ROOT)/build/ccache
export CCACHE_BASEDIR ?= $(REPO_ROOT)
endif

# C sources are compiled as C and linked into the simulator
C_OBJECTS := $(patsubst %.c,$(BUILD_DIR)/c/%.o,$(TEST_C))
SVDPI_INCLUDE = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: verilate build locked-verilate locked-build run build-dir

build-dir:
	@echo $(BUILD_DIR)

# Parallel runs of one build wait for each other on the lock. The test runner
# starts verilate and build as two steps, because Verilator itself uses two
# threads while the C++ compile uses VERILATOR_JOBS.
verilate build:
	@command -v verilator >/dev/null || { echo "error: verilator not found on PATH" >&2; exit 1; }
	@mkdir -p $(BUILD_DIR)
	flock $(BUILD_DIR).lock $(MAKE) --no-print-directory -f $(TEST_MAKEFILE) locked-$@

# The simulator's own makefile does not track the C objects, so a newer object
# removes the binary to force a link. Verilator skips its own run when the
# sources and options are unchanged.
locked-verilate: $(C_OBJECTS)
	@for object in $(C_OBJECTS); do \
		if [ $$object -nt $(TEST_BINARY) ]; then rm -f $(TEST_BINARY); fi; done
	cd $(REPO_ROOT) && verilator $(VERILATOR_FLAGS) $(TEST_SV) $(C_OBJECTS)

# The optimization level is passed to the model's makefile and not seen by
# Verilator, so a change of level removes the objects built at the old one
locked-build: locked-verilate
	@echo "$(MODEL_OPT)" | cmp -s - $(BUILD_DIR)/model_opt.txt || \
		{ rm -f $(BUILD_DIR)/*.o $(BUILD_DIR)/*.gch $(TEST_BINARY); echo "$(MODEL_OPT)" > $(BUILD_DIR)/model_opt.txt; }
	$(MAKE) --no-print-directory -C $(BUILD_DIR) -f V$(TEST_TOP).mk -j $(VERILATOR_JOBS) $(MODEL_OPT)

# Every C object depends on every header of the model and of its own
# folder. Dependency files are not used, because with the ccache base folder
# they name paths relative to the directory make was started from, and from
# any other directory a header edit then rebuilds nothing.
C_HEADERS := $(sort $(wildcard $(REPO_ROOT)/dv/model/*.h \
	$(addprefix $(REPO_ROOT)/,$(addsuffix *.h,$(dir $(TEST_C))))))

$(BUILD_DIR)/c/%.o: $(REPO_ROOT)/%.c $(C_HEADERS)
	@mkdir -p $(@D)
	$(OBJCACHE) $(CC) -O2 -I$(SVDPI_INCLUDE) $(TEST_CFLAGS) -c $< -o $@

run: build
	cd $(REPO_ROOT) && $(TEST_BINARY) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		+seed=$(SEED) $(TEST_PLUSARGS)
