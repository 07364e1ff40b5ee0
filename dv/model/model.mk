# Standalone build of the channel and chain model, and the checks that use it
REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
BUILD_DIR := $(REPO_ROOT)/build/model
MODEL := $(BUILD_DIR)/cfec_model
MODEL_C := $(addprefix $(REPO_ROOT)/dv/model/,cfec_model_main.c cfec_chain.c cfec_channel.c \
	cfec_front_model.c cfec_output_model.c cfec_code.c cfec_decoder_model.c)
CASE ?= qpsk_noiseless_n32

.PHONY: model combiner chain

model: $(MODEL)

# Several checks start this make at once. The link writes a temporary file and
# renames it, because a check that found the binary half written would fail.
$(MODEL): $(MODEL_C) $(wildcard $(REPO_ROOT)/dv/model/*.h)
	@mkdir -p $(BUILD_DIR)
	flock $(BUILD_DIR).lock sh -c '$(CC) -O2 -std=gnu11 -Wall -o $@.$$$$ $(MODEL_C) -lm && mv -f $@.$$$$ $@'

combiner: $(MODEL)
	python3 $(REPO_ROOT)/dv/py/check_combiner.py $(MODEL)

chain: $(MODEL)
	$(MODEL) run $(REPO_ROOT)/dv/tests/cases/$(CASE).case
