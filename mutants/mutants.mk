# Mutation run: each row of mutants/mutants.tsv is applied to its own copy of the tree under
# $(BUILD)/mutants/<id>/ and run against the test named in the row. The target fails unless
# every mutant is killed or waived (at most two, each with its reason in the table).
BUILD           ?= build
MUTANTS_TABLE   := mutants/mutants.tsv
MUTANTS_DIR     := $(BUILD)/mutants
MUTANTS_TIMEOUT ?= 300
MUTANT_IDS      := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$1}' $(MUTANTS_TABLE))

.PHONY: mutants $(addprefix mutant-,$(MUTANT_IDS))
mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@killed=0; survived=0; invalid=0; waived=0; \
	printf '%-4s %-7s %-30s %-34s %-8s %s\n' id kind line test verdict detail; \
	for id in $(MUTANT_IDS); do \
	  IFS=$$'\t' read -r _ kind where test verdict detail < $(MUTANTS_DIR)/$$id.verdict; \
	  printf '%-4s %-7s %-30s %-34s %-8s %s\n' $$id $$kind $${where#rtl/} $$test $$verdict "$$detail"; \
	  case $$verdict in \
	    KILLED) killed=$$((killed+1));; \
	    SURVIVED) survived=$$((survived+1)); \
	      [ -n "$$(awk -F'\t' -v id=$$id '$$1 == id {print $$8}' $(MUTANTS_TABLE))" ] && waived=$$((waived+1));; \
	    *) invalid=$$((invalid+1));; \
	  esac; \
	done; \
	echo "$$killed killed, $$survived survived ($$waived waived), $$invalid invalid"; \
	[ $$invalid -eq 0 ] && [ $$survived -eq $$waived ] && [ $$waived -le 2 ]

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%:
	@mkdir -p $(MUTANTS_DIR)
	@mutants/run_mutant.sh $* $(MUTANTS_DIR) $(MUTANTS_TIMEOUT); cut -f1,5 $(MUTANTS_DIR)/$*.verdict
