# Formal proofs (SymbiYosys): every task of every formal/*.sby runs into $(BUILD)/formal/.
# `formal` fails unless each prove task is PROVEN and each cover task reaches every cover;
# an undecided, timed-out or erroring task is a failure. Each .sby file is its own target
# (formal-<job>), so `make -jN formal` runs N files at once; each writes <job>.verdict.
BUILD      ?= build
SBY        ?= sby
FORMAL_SBY ?= $(sort $(wildcard formal/*.sby))
FORMAL_DIR := $(abspath $(BUILD))/formal
FORMAL_JOBS := $(basename $(notdir $(FORMAL_SBY)))

.PHONY: formal $(FORMAL_JOBS:%=formal-%)
formal: $(FORMAL_JOBS:%=formal-%)
	@fail=0; \
	[ -n "$(FORMAL_SBY)" ] || { echo "no formal/*.sby was found"; fail=1; }; \
	for job in $(FORMAL_JOBS); do \
	  if [ ! -s $(FORMAL_DIR)/$$job.verdict ]; then echo "FAILED: $$job (no verdict)"; fail=1; continue; fi; \
	  cat $(FORMAL_DIR)/$$job.verdict; \
	  ! grep -q '^FAILED' $(FORMAL_DIR)/$$job.verdict || fail=1; \
	done; \
	[ $$fail -eq 0 ] && echo "formal: every proof PROVEN" || { echo "formal: FAILED"; exit 1; }

$(FORMAL_JOBS:%=formal-%): formal-%:
	@mkdir -p $(FORMAL_DIR); job=$*; prefix=$(FORMAL_DIR)/$$job; verdict=$$prefix.verdict; \
	rm -rf $${prefix}_* $$verdict; \
	( cd formal && TMPDIR=/tmp $(SBY) -f --prefix $$prefix $$job.sby ) > $$prefix.log 2>&1; rc=$$?; \
	tasks=$$(cd formal && $(SBY) --dumptasks $$job.sby); \
	{ [ -n "$$tasks" ] || echo "FAILED: $$job (no task) log: $$prefix.log"; \
	  for task in $$tasks; do \
	    workdir=$${prefix}_$$task; status=MISSING; seconds=?; \
	    [ -s $$workdir/status ] && status=$$(cut -d' ' -f1 $$workdir/status); \
	    mode=$$(awk '$$1 == "mode" {print $$2; exit}' $$workdir/config.sby 2>/dev/null); \
	    line=$$(grep -h 'Elapsed clock time' $$workdir/logfile.txt 2>/dev/null | tail -1); \
	    [ -n "$$line" ] && seconds=$$(echo "$$line" | sed 's/.*(\([0-9]*\))[[:space:]]*$$/\1/'); \
	    if [ "$$status" = PASS ] && [ "$$mode" = prove ]; then \
	      echo "PROVEN $$job $$task ($$seconds s)"; \
	    elif [ "$$status" = PASS ] && [ "$$mode" = cover ]; then \
	      echo "COVERED $$job $$task ($$seconds s)"; \
	    else \
	      echo "FAILED: $$job $$task ($$status, mode $$mode, $$seconds s) log: $$workdir/logfile.txt"; \
	    fi; \
	  done; \
	  [ $$rc -eq 0 ] || echo "FAILED: $$job (sby exit $$rc) log: $$prefix.log"; \
	} > $$verdict; \
	echo "formal $$job: $$(grep -c '^FAILED' $$verdict) failed of $$(wc -l < $$verdict)"
