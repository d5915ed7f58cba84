# Coverage: every unit test and every top-level run, rebuilt with Verilator line, branch and
# cover-property coverage under $(BUILD)/coverage/ and run once with the plusargs of `make test`.
# The merged data gives per-file line and branch figures for rtl/*.v (report.txt there); the
# target fails on a failing run, a missing coverage file, an unreached cover property, or line
# or branch coverage of rtl/ below COV_MIN_PERCENT. Exclusions, each with its reason, are in
# coverage/exclusions.txt. It runs with -j$(nproc) unless -j is given.
#
# `coverage` starts a second make on this file with BUILD set to $(BUILD)/coverage. That one
# replaces the top-level run rule of tests/tb/tb.mk (same run list, seeds and plusargs, plus a
# coverage file per run), then reads the Makefile for its flags, unit list and program build.

ifndef COVERAGE_MK_INCLUDED
COVERAGE_MK_INCLUDED := 1

COV_MK          := $(lastword $(MAKEFILE_LIST))
COV_SRC         := $(patsubst %/,%,$(dir $(COV_MK)))
COV_MIN_PERCENT := 90
COV_VFLAGS      := --coverage-line --coverage-user
VERILATOR_COVERAGE ?= verilator_coverage
COV_PYTHON      ?= python3

ifndef COV_SUB
# ------------------------------------------------------------------ entry from the Makefile
BUILD ?= build
COV_DIR := $(BUILD)/coverage

.PHONY: coverage
coverage:
	@mkdir -p $(COV_DIR)
	@+$(MAKE) --no-print-directory -f $(COV_MK) COV_SUB=1 BUILD=$(COV_DIR) \
	  $(if $(findstring -j,$(MAKEFLAGS)),,-j$(shell nproc)) coverage-report

else
# ------------------------------------------------------------------ the coverage build
COV_DIR := $(BUILD)
COV_DAT := $(COV_DIR)/dat

# The top-level run rule of tests/tb/tb.mk with a coverage file added. It keeps the
# TEST_RESULTS line first so that the seeds and picks drawn from its length are unchanged.
override define tb_test_rule
TEST_RESULTS += $(RESULTS)/tb/$(1)/$(2).result
COV_TB_RESULTS += $(RESULTS)/tb/$(1)/$(2).result
$(RESULTS)/tb/$(1)/$(2).result: $(TB_BUILD)/$(1)/build.status $(3)
	@mkdir -p $$(@D) $(LOGS)/tb/$(1) $(COV_DAT)/tb/$(1)
	@log=$(LOGS)/tb/$(1)/$(2).log; dat=$(COV_DAT)/tb/$(1)/$(2).dat; rm -f $$$$dat; \
	if [ "$$$$(cat $(TB_BUILD)/$(1)/build.status)" != PASS ]; then \
	  cp $(TB_BUILD)/$(1)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(TB_TIMEOUT) $(TB_BUILD)/$(1)/Vtb_top +verilator+rand+reset+2 \
	       +verilator+seed+$(words $(TEST_RESULTS)) $(if $(3),+elf=$(3)) $(4) \
	       +verilator+coverage+file+$$$$dat > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) coverage tb/$(1)/$(2)"
endef

COV_TB_RESULTS :=
include Makefile

# Both the unit builds below and the top-level build rule of tb.mk take VFLAGS. The unit models
# are compiled unoptimised as tb.mk does for its own: the largest compiles in a third of the
# CPU time and the runs stay short.
VFLAGS += $(COV_VFLAGS)
COV_UNIT_VFLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# Unit tests: the Makefile's list, flags and plusargs, one coverage file per test.
COV_UNIT_RESULTS := $(patsubst tests/unit/%.f,$(RESULTS)/unit/%.result,$(UNIT_F))

$(COV_UNIT_RESULTS): $(RESULTS)/unit/%.result: tests/unit/%.f $(RTL_FILES) $(SVA_FILES) $(wildcard tests/unit/*/*) $(COV_MK)
	@mkdir -p $(@D) $(dir $(LOGS)/unit/$*) $(BUILD)/unit/$* $(dir $(COV_DAT)/unit/$*)
	@log=$(LOGS)/unit/$*.log; obj=$(BUILD)/unit/$*; dat=$(COV_DAT)/unit/$*.dat; rm -f $$dat; \
	plus="$$(cat tests/unit/$*.plusargs 2>/dev/null)"; \
	if ! $(VERILATOR) $(VFLAGS) $(COV_UNIT_VFLAGS) -f $< -Mdir $$obj -o Vtb > $$log 2>&1; then \
	  echo "FAIL build error" > $@; \
	elif timeout $(TEST_TIMEOUT) $$obj/Vtb $(RUNFLAGS) $$plus +verilator+coverage+file+$$dat >> $$log 2>&1 \
	     && grep -q "TEST PASSED" $$log; then \
	  echo PASS > $@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $@; \
	fi; \
	echo "$$(cut -d' ' -f1 $@) coverage unit/$*"

COV_RESULTS := $(COV_UNIT_RESULTS) $(COV_TB_RESULTS)
COV_DATS    := $(patsubst $(RESULTS)/%.result,$(COV_DAT)/%.dat,$(COV_RESULTS))

# Every run must pass and leave its coverage file; the report is written either way.
.PHONY: coverage-report
coverage-report: $(COV_RESULTS)
	@fail=0; present=""; : > $(COV_DIR)/runs.txt; \
	for result in $(COV_RESULTS); do \
	  name=$${result#$(RESULTS)/}; name=$${name%.result}; dat=$(COV_DAT)/$$name.dat; \
	  verdict=$$(cat $$result 2>/dev/null); \
	  if [ "$$verdict" != PASS ]; then \
	    fail=1; echo "FAILED: $$name ($${verdict:-no result}) log: $(LOGS)/$$name.log" | tee -a $(COV_DIR)/runs.txt; \
	  elif [ ! -s $$dat ]; then \
	    fail=1; echo "FAILED: $$name (no coverage file $$dat)" | tee -a $(COV_DIR)/runs.txt; \
	  fi; \
	  [ -s $$dat ] && present="$$present $$dat"; \
	done; \
	echo "$(words $(COV_RESULTS)) runs ($(words $(COV_UNIT_RESULTS)) unit, $(words $(COV_TB_RESULTS)) top-level)" >> $(COV_DIR)/runs.txt; \
	[ -n "$$present" ] || { echo "no coverage file was written"; exit 1; }; \
	rm -f $(COV_DIR)/merged.dat $(COV_DIR)/merged.info; \
	$(VERILATOR_COVERAGE) -write $(COV_DIR)/merged.dat $$present > $(COV_DIR)/merge.log 2>&1 \
	  && $(VERILATOR_COVERAGE) -write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1 \
	  || { echo "verilator_coverage failed: see $(COV_DIR)/merge.log"; exit 1; }; \
	$(COV_PYTHON) $(COV_SRC)/summarize.py --info $(COV_DIR)/merged.info --dat $(COV_DIR)/merged.dat \
	  --exclusions $(COV_SRC)/exclusions.txt --runs $(COV_DIR)/runs.txt --min $(COV_MIN_PERCENT) \
	  $(RTL_FILES) > $(COV_DIR)/report.txt; verdict=$$?; \
	cat $(COV_DIR)/report.txt; \
	[ $$fail -eq 0 ] || echo "coverage: FAILED (a run failed or left no coverage file)"; \
	[ $$fail -eq 0 ] && [ $$verdict -eq 0 ]

endif
endif
