# Builds the core model's self-test into $(BUILD)/model/ and runs it on every test program
# (target model-selftest). Brings in the program build if the including Makefile has not.

BUILD ?= build
MODEL_SELFTEST_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_DIR := $(patsubst %/,%,$(dir $(MODEL_SELFTEST_DIR)))
MODEL_OUT := $(BUILD)/model

ifndef CASES_ELF32
include $(MODEL_DIR)/../cases/cases.mk
endif

MODEL_CC ?= cc
MODEL_CFLAGS ?= -std=c99 -O2 -g -Wall -Wextra -Wpedantic -Wshadow -Werror

MODEL_SELFTEST_BIN := $(MODEL_OUT)/core_selftest
MODEL_SELFTEST_SRC := $(MODEL_DIR)/core_model.c $(MODEL_SELFTEST_DIR)/core_selftest.c
MODEL_HEADERS := $(wildcard $(MODEL_DIR)/*.h)

.PHONY: model-selftest
model-selftest: $(MODEL_SELFTEST_BIN) $(CASES_ELF32) $(CASES_ELF64)
	$(MODEL_SELFTEST_BIN) $(CASES_ELF32) $(CASES_ELF64)

$(MODEL_SELFTEST_BIN): $(MODEL_SELFTEST_SRC) $(MODEL_HEADERS) $(MODEL_SELFTEST_DIR)/selftest.mk
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_DIR) -o $@ $(MODEL_SELFTEST_SRC)
