# Threshold sweep of the window decoder model, run outside CI
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD_DIR := $(REPO_ROOT)/build/sweep
SWEEP := $(BUILD_DIR)/cfec_sweep
SWEEP_C := $(addprefix $(REPO_ROOT)/dv/model/,cfec_sweep.c cfec_code.c cfec_decoder_model.c)
SWEEP_N ?= 128
SWEEP_THREADS ?= 4
SWEEP_ARGS ?=
SWEEP_REPORT ?= $(BUILD_DIR)/sweep_report.txt

.PHONY: sweep

sweep: $(SWEEP)
	$(SWEEP) -n $(SWEEP_N) -t $(SWEEP_THREADS) $(SWEEP_ARGS) -o $(SWEEP_REPORT)

$(SWEEP): $(SWEEP_C) $(wildcard $(REPO_ROOT)/dv/model/*.h)
	@mkdir -p $(BUILD_DIR)
	$(CC) -O2 -std=gnu11 -Wall -Wextra -I$(REPO_ROOT)/dv/model -o $@ $(SWEEP_C) -lm -lpthread
