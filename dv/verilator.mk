REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
TEST_MAKEFILE := $(abspath $(firstword $(MAKEFILE_LIST)))

# SETTINGS
# The including makefile sets TEST_NAME, TEST_TOP and TEST_SV (files and -f
# lists) and may set TEST_C, TEST_DEFINES, TEST_CFLAGS, TEST_FLAGS and
# TEST_PLUSARGS. SEED comes from the command line.
SEED ?= 1
BUILD_DIR := $(REPO_ROOT)/build/$(TEST_NAME)
TEST_BINARY := $(BUILD_DIR)/V$(TEST_TOP)

# COVERAGE
# COVERAGE=1 builds in its own folder with line and cover-point coverage and
# the bound cover modules, and the run writes its database to COVERAGE_FILE.
ifeq ($(COVERAGE),1)
BUILD_DIR := $(REPO_ROOT)/build/coverage/$(TEST_NAME)
TEST_BINARY := $(BUILD_DIR)/V$(TEST_TOP)
COVERAGE_FILE ?= $(BUILD_DIR)/coverage.dat
TEST_FLAGS += --coverage-line --coverage-user dv/coverage.vlt
TEST_SV += -f rtl/cfec_covers.f
TEST_PLUSARGS += +verilator+coverage+file+$(abspath $(COVERAGE_FILE))
endif

VERILATOR_FLAGS := --binary --timing --assert -Wall -j 2 --quiet-stats \
	--x-assign unique --x-initial unique --timescale 1ns/1ps \
	--top-module $(TEST_TOP) --Mdir $(BUILD_DIR) -CFLAGS -O2 \
	$(addprefix +define+,$(TEST_DEFINES)) $(TEST_FLAGS) \
	rtl/lint/cfec.vlt

# C sources are compiled as C and linked into the simulator
C_OBJECTS := $(patsubst %.c,$(BUILD_DIR)/c/%.o,$(TEST_C))
SVDPI_INCLUDE = $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: build locked-build run

# Parallel runs of one build wait for each other on the lock
build:
	@command -v verilator >/dev/null || { echo "error: verilator not found on PATH" >&2; exit 1; }
	@mkdir -p $(BUILD_DIR)
	flock $(BUILD_DIR).lock $(MAKE) --no-print-directory -f $(TEST_MAKEFILE) locked-build

# The simulator's own makefile does not track the C objects, so a newer object
# removes the binary to force a link
locked-build: $(C_OBJECTS)
	@for object in $(C_OBJECTS); do \
		if [ $$object -nt $(TEST_BINARY) ]; then rm -f $(TEST_BINARY); fi; done
	cd $(REPO_ROOT) && verilator $(VERILATOR_FLAGS) $(TEST_SV) $(C_OBJECTS)

$(BUILD_DIR)/c/%.o: $(REPO_ROOT)/%.c
	@mkdir -p $(@D)
	$(CC) -O2 -MMD -MP -I$(SVDPI_INCLUDE) $(TEST_CFLAGS) -c $< -o $@

-include $(C_OBJECTS:.o=.d)

run: build
	cd $(REPO_ROOT) && $(TEST_BINARY) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
		+seed=$(SEED) $(TEST_PLUSARGS)
