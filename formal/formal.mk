# Formal proofs (SymbiYosys): every task of every formal/*.sby runs into $(BUILD)/formal/.
# `formal` fails unless each prove task is PROVEN and each cover task reaches every cover;
# an undecided, timed-out or erroring task is a failure.
BUILD      ?= build
SBY        ?= sby
FORMAL_SBY := $(sort $(wildcard formal/*.sby))
FORMAL_DIR := $(abspath $(BUILD))/formal

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR); fail=0; \
	for sbyfile in $(FORMAL_SBY); do \
	  job=$$(basename $$sbyfile .sby); prefix=$(FORMAL_DIR)/$$job; \
	  rm -rf $${prefix}_*; \
	  ( cd formal && TMPDIR=/tmp $(SBY) -f --prefix $$prefix $$job.sby ) > $$prefix.log 2>&1; rc=$$?; \
	  tasks=$$(cd formal && $(SBY) --dumptasks $$job.sby); \
	  [ -n "$$tasks" ] || { echo "FAILED: $$job (no task) log: $$prefix.log"; fail=1; }; \
	  for task in $$tasks; do \
	    workdir=$${prefix}_$$task; verdict=MISSING; seconds=?; \
	    [ -s $$workdir/status ] && verdict=$$(cut -d' ' -f1 $$workdir/status); \
	    mode=$$(awk '$$1 == "mode" {print $$2; exit}' $$workdir/config.sby 2>/dev/null); \
	    line=$$(grep -h 'Elapsed clock time' $$workdir/logfile.txt 2>/dev/null | tail -1); \
	    [ -n "$$line" ] && seconds=$$(echo "$$line" | sed 's/.*(\([0-9]*\))[[:space:]]*$$/\1/'); \
	    if [ "$$verdict" = PASS ] && [ "$$mode" = prove ]; then \
	      echo "PROVEN $$job $$task ($$seconds s)"; \
	    elif [ "$$verdict" = PASS ] && [ "$$mode" = cover ]; then \
	      echo "COVERED $$job $$task ($$seconds s)"; \
	    else \
	      echo "FAILED: $$job $$task ($$verdict, mode $$mode, $$seconds s) log: $$workdir/logfile.txt"; fail=1; \
	    fi; \
	  done; \
	  [ $$rc -eq 0 ] || { echo "FAILED: $$job (sby exit $$rc) log: $$prefix.log"; fail=1; }; \
	done; \
	[ -n "$(FORMAL_SBY)" ] || { echo "no formal/*.sby was found"; fail=1; }; \
	[ $$fail -eq 0 ] && echo "formal: every proof PROVEN" || { echo "formal: FAILED"; exit 1; }
