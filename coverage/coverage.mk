# Coverage: the runs of `make test` are the coverage runs. Every unit and top-level test build
# carries Verilator line, branch and cover-point coverage (COV_VFLAGS, set in the Makefile) and
# every run writes its coverage file next to its result ($(RESULTS)/<name>.dat). This target
# builds nothing of its own: it depends on those results (a test not yet run is run once, as
# `make test` would), merges the coverage files under $(BUILD)/coverage/ and judges them. Per-file
# line and branch figures for rtl/*.v are in report.txt there. The target fails on a failing run,
# a missing coverage file, a test-plan cover point (coverage/cover_points.txt) that is absent or
# unreached, any other unreached cover property, or line or branch coverage of rtl/ below
# COV_MIN_PERCENT. Exclusions, each with its reason, are in coverage/exclusions.txt.
# Included by the Makefile after every test fragment.

COV_MK          := $(lastword $(MAKEFILE_LIST))
COV_SRC         := $(patsubst %/,%,$(dir $(COV_MK)))
COV_DIR         := $(BUILD)/coverage
COV_MIN_PERCENT := 90
COV_POINTS      := $(COV_SRC)/cover_points.txt
VERILATOR_COVERAGE ?= verilator_coverage
COV_PYTHON      ?= python3

# The runs: every unit test (the Makefile's list, by the same pattern) and every top-level run of
# tests/tb/tb.mk and of each companion's tests/<block>/<block>.mk (included before this file).
COV_UNIT_RESULTS := $(patsubst tests/unit/%.f,$(RESULTS)/unit/%.result,$(sort $(wildcard tests/unit/*/*.f)))
# The detection table is a summary of injection runs, not a simulation: it has no coverage file.
COV_TB_RESULTS   := $(filter-out $(TB_DETECT_TABLE),\
                      $(filter $(RESULTS)/tb/% $(RESULTS)/funnel/% $(RESULTS)/watch/% $(RESULTS)/axi_check/% $(RESULTS)/jtag/% \
                        $(RESULTS)/lockstep/%,$(TEST_RESULTS)))
COV_RESULTS      := $(COV_UNIT_RESULTS) $(COV_TB_RESULTS)

# Every run must pass and leave its coverage file, but for a failing run listed in
# tests/known_failures.txt, which is reported as `make test` reports it and not merged; the
# report is written either way.
.PHONY: coverage
coverage: $(COV_RESULTS) $(COV_POINTS) $(COV_SRC)/summarize.py $(COV_SRC)/exclusions.txt
	@mkdir -p $(COV_DIR)
	@fail=0; : > $(COV_DIR)/runs.txt; : > $(COV_DIR)/dat-list.txt; \
	for result in $(COV_RESULTS); do \
	  name=$${result#$(RESULTS)/}; name=$${name%.result}; dat=$${result%.result}.dat; \
	  verdict=$$(cat $$result 2>/dev/null); \
	  if [ "$$verdict" != PASS ] && grep -qE "^$$name([[:space:]]|$$)" tests/known_failures.txt 2>/dev/null; then \
	    echo "known failure: $$name (see tests/known_failures.txt), not merged"; continue; \
	  elif [ "$$verdict" != PASS ]; then \
	    fail=1; echo "FAILED: $$name ($${verdict:-no result}) log: $(LOGS)/$$name.log" | tee -a $(COV_DIR)/runs.txt; \
	  elif [ ! -s $$dat ]; then \
	    fail=1; echo "FAILED: $$name (no coverage file $$dat from its run)" | tee -a $(COV_DIR)/runs.txt; \
	  fi; \
	  [ -s $$dat ] && echo $$dat >> $(COV_DIR)/dat-list.txt; \
	done; \
	echo "$(words $(COV_RESULTS)) runs ($(words $(COV_UNIT_RESULTS)) unit, $(words $(COV_TB_RESULTS)) top-level)" >> $(COV_DIR)/runs.txt; \
	[ -s $(COV_DIR)/dat-list.txt ] || { echo "no coverage file was written"; exit 1; }; \
	rm -f $(COV_DIR)/merged.dat $(COV_DIR)/merged.info; \
	$(VERILATOR_COVERAGE) -write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/dat-list.txt) > $(COV_DIR)/merge.log 2>&1 \
	  && $(VERILATOR_COVERAGE) -write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1 \
	  || { echo "verilator_coverage failed: see $(COV_DIR)/merge.log"; exit 1; }; \
	$(COV_PYTHON) $(COV_SRC)/summarize.py --info $(COV_DIR)/merged.info --dat $(COV_DIR)/merged.dat \
	  --exclusions $(COV_SRC)/exclusions.txt --cover-points $(COV_POINTS) --runs $(COV_DIR)/runs.txt \
	  --min $(COV_MIN_PERCENT) $(RTL_FILES) > $(COV_DIR)/report.txt; verdict=$$?; \
	cat $(COV_DIR)/report.txt; \
	[ $$fail -eq 0 ] || echo "coverage: FAILED (a run failed or left no coverage file)"; \
	[ $$fail -eq 0 ] && [ $$verdict -eq 0 ]
