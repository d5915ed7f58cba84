# Builds the test programs for rv32i/ilp32 and rv64i/lp64 into $(BUILD)/cases/{rv32,rv64}/:
# the hand-written ones here and the random ones from gen_random.py, one per seed.
# Defines CASES_ELF32, CASES_ELF64 and the phony target cases. Include with BUILD set.

ifndef CASES_MK_INCLUDED
CASES_MK_INCLUDED := 1

BUILD ?= build
CASES_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
CASES_OUT := $(BUILD)/cases

CASES_RISCV_CC ?= riscv64-unknown-elf-gcc
CASES_PYTHON ?= python3
CASES_RANDOM_SEEDS ?= 1 2 3 4 5 6 7 8

CASES_COMMON_FLAGS := -nostdlib -nostartfiles -static -mno-relax -mcmodel=medany \
                      -T $(CASES_DIR)/link.ld -I$(CASES_DIR)
CASES_RV32_FLAGS := -march=rv32i -mabi=ilp32
CASES_RV64_FLAGS := -march=rv64i -mabi=lp64

CASES_DIRECTED := $(basename $(notdir $(wildcard $(CASES_DIR)/*.S)))
CASES_RANDOM := $(addprefix random_,$(CASES_RANDOM_SEEDS))
CASES_RANDOM_SRC := $(CASES_RANDOM:%=$(CASES_OUT)/gen/%.S)

CASES_DIRECTED_ELF32 := $(CASES_DIRECTED:%=$(CASES_OUT)/rv32/%.elf)
CASES_DIRECTED_ELF64 := $(CASES_DIRECTED:%=$(CASES_OUT)/rv64/%.elf)
CASES_RANDOM_ELF32 := $(CASES_RANDOM:%=$(CASES_OUT)/rv32/%.elf)
CASES_RANDOM_ELF64 := $(CASES_RANDOM:%=$(CASES_OUT)/rv64/%.elf)

CASES_ELF32 := $(CASES_DIRECTED_ELF32) $(CASES_RANDOM_ELF32)
CASES_ELF64 := $(CASES_DIRECTED_ELF64) $(CASES_RANDOM_ELF64)

CASES_DEPS := $(CASES_DIR)/link.ld $(CASES_DIR)/case.h $(CASES_DIR)/cases.mk

.PHONY: cases
cases: $(CASES_ELF32) $(CASES_ELF64)

$(CASES_DIRECTED_ELF32): $(CASES_OUT)/rv32/%.elf: $(CASES_DIR)/%.S $(CASES_DEPS)
	@mkdir -p $(@D)
	$(CASES_RISCV_CC) $(CASES_RV32_FLAGS) $(CASES_COMMON_FLAGS) -o $@ $<

$(CASES_DIRECTED_ELF64): $(CASES_OUT)/rv64/%.elf: $(CASES_DIR)/%.S $(CASES_DEPS)
	@mkdir -p $(@D)
	$(CASES_RISCV_CC) $(CASES_RV64_FLAGS) $(CASES_COMMON_FLAGS) -o $@ $<

$(CASES_RANDOM_ELF32): $(CASES_OUT)/rv32/%.elf: $(CASES_OUT)/gen/%.S $(CASES_DEPS)
	@mkdir -p $(@D)
	$(CASES_RISCV_CC) $(CASES_RV32_FLAGS) $(CASES_COMMON_FLAGS) -o $@ $<

$(CASES_RANDOM_ELF64): $(CASES_OUT)/rv64/%.elf: $(CASES_OUT)/gen/%.S $(CASES_DEPS)
	@mkdir -p $(@D)
	$(CASES_RISCV_CC) $(CASES_RV64_FLAGS) $(CASES_COMMON_FLAGS) -o $@ $<

$(CASES_RANDOM_SRC): $(CASES_OUT)/gen/random_%.S: $(CASES_DIR)/gen_random.py
	$(CASES_PYTHON) $(CASES_DIR)/gen_random.py $(@D) $*

endif
