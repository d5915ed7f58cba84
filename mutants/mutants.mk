# Mutation run: each row of mutants/mutants.tsv is applied to its own copy of the tree under
# $(BUILD)/mutants/<id>/ and run against the test named in the row. The target fails unless
# every mutant is killed or waived (at most two per block: monitor, funnel, watch unit, each
# with its reason in the table). A waived survivor counts only with its equivalence proof,
# mutants/<id>.eqy, passing: eqy runs it in $(BUILD)/mutants/<id>.eqy/, where gold/ is this
# tree and gate/ the mutant's copy.
BUILD           ?= build
MUTANTS_TABLE   := mutants/mutants.tsv
MUTANTS_DIR     := $(BUILD)/mutants
MUTANTS_TIMEOUT ?= 300
MUTANTS_EQY_TIMEOUT ?= 3600
MUTANTS_EQY_JOBS    ?= 4
EQY             ?= eqy
MUTANT_IDS      := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$1}' $(MUTANTS_TABLE))
MUTANT_PROOF_IDS := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ && $$8 != "" {print $$1}' $(MUTANTS_TABLE))

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix mutant-proof-,$(MUTANT_PROOF_IDS))
mutants: $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix mutant-proof-,$(MUTANT_PROOF_IDS))
	@killed=0; survived=0; invalid=0; waived=0; declare -A block_waived; \
	printf '%-4s %-7s %-30s %-34s %-8s %s\n' id kind line test verdict detail; \
	for id in $(MUTANT_IDS); do \
	  IFS=$$'\t' read -r _ kind where test verdict detail < $(MUTANTS_DIR)/$$id.verdict; \
	  proof=""; \
	  if [ "$$verdict" = SURVIVED ] && [ -n "$$(awk -F'\t' -v id=$$id '$$1 == id {print $$8}' $(MUTANTS_TABLE))" ]; then \
	    proof=$$(cat $(MUTANTS_DIR)/$$id.proof 2>/dev/null); proof=$${proof:-FAIL no proof result}; \
	    detail="$$detail; proof mutants/$$id.eqy: $$proof"; \
	  fi; \
	  printf '%-4s %-7s %-30s %-34s %-8s %s\n' $$id $$kind $${where#rtl/} $$test $$verdict "$$detail"; \
	  case $$verdict in \
	    KILLED) killed=$$((killed+1));; \
	    SURVIVED) survived=$$((survived+1)); \
	      case $$where in rtl/apron_funnel*) block=funnel;; rtl/apron_watch*) block=watch;; *) block=monitor;; esac; \
	      if [ "$${proof%% *}" = PASS ]; then \
	        waived=$$((waived+1)); block_waived[$$block]=$$(( $${block_waived[$$block]:-0} + 1 )); \
	      fi;; \
	    *) invalid=$$((invalid+1));; \
	  esac; \
	done; \
	echo "$$killed killed, $$survived survived ($$waived waived with a passing proof), $$invalid invalid"; \
	over=0; for block in monitor funnel watch; do \
	  [ $${block_waived[$$block]:-0} -le 2 ] || { echo "$$block: $${block_waived[$$block]} waived, at most 2"; over=1; }; \
	done; \
	[ $$invalid -eq 0 ] && [ $$survived -eq $$waived ] && [ $$over -eq 0 ]

# A mutant's test builds without coverage (run_mutant.sh), against the run-time library of
# VFLAGS alone (the Makefile's VLRT), built here once for every mutant.
MUTANTS_VLRT_DIR := $(call vlrt_dir,$(VFLAGS))
ifneq ($(MUTANTS_VLRT_DIR),$(VLRT_DIR))
$(eval $(call vlrt_rule,$(MUTANTS_VLRT_DIR),$(VFLAGS)))
endif
$(addprefix mutant-,$(MUTANT_IDS)): export VLRT_ROOT := $(VLRT_ROOT)
$(addprefix mutant-,$(MUTANT_IDS)): mutant-%: $(MUTANTS_VLRT_DIR)/vlrt.status
	@mkdir -p $(MUTANTS_DIR)
	@mutants/run_mutant.sh $* $(MUTANTS_DIR) $(MUTANTS_TIMEOUT); cut -f1,5 $(MUTANTS_DIR)/$*.verdict

# The proof of a waived row: PASS only when eqy says the designs are equivalent; a missing
# .eqy file, a stale copy, an undecided partition or a time-out is FAIL.
$(addprefix mutant-proof-,$(MUTANT_PROOF_IDS)): mutant-proof-%: mutant-%
	@dir=$(MUTANTS_DIR)/$*.eqy; rm -rf $$dir $(MUTANTS_DIR)/$*.proof; mkdir -p $$dir; \
	ln -s $(CURDIR) $$dir/gold; ln -s $(abspath $(MUTANTS_DIR))/$* $$dir/gate; \
	if [ ! -f mutants/$*.eqy ]; then \
	  echo "FAIL no mutants/$*.eqy" > $(MUTANTS_DIR)/$*.proof; \
	elif [ "$$(cut -f5 $(MUTANTS_DIR)/$*.verdict 2>/dev/null)" != SURVIVED ]; then \
	  echo "FAIL not run: the mutant did not survive" > $(MUTANTS_DIR)/$*.proof; \
	elif (cd $$dir && TMPDIR=/tmp timeout $(MUTANTS_EQY_TIMEOUT) $(EQY) -f -j$(MUTANTS_EQY_JOBS) \
	        $(CURDIR)/mutants/$*.eqy -d work > eqy.log 2>&1) \
	     && grep -q "Successfully proved designs equivalent" $$dir/eqy.log; then \
	  echo PASS > $(MUTANTS_DIR)/$*.proof; \
	else \
	  echo "FAIL see $$dir/eqy.log" > $(MUTANTS_DIR)/$*.proof; \
	fi; \
	echo "$$(cat $(MUTANTS_DIR)/$*.proof) proof $*"
