# The XLEN = 64 record stream against an independent ISS: QEMU's user-mode qemu-riscv64 on a
# bare RV64I CPU runs every rv64 program (linked a second time with the user-mode entry stub
# of tests/cases/iss/entry.S), and the RETIRE records of a clean run of the rv64 testbench
# build on each pipeline must equal its commit sequence (rules in iss_compare.py). Each pair
# writes $(RESULTS)/iss/<program>_s<stages>.result. Included after tests/tb/tb.mk.

ISS_DIR        := tests/iss
ISS_OUT        := $(BUILD)/iss
ISS_QEMU       ?= qemu-riscv64
ISS_NM         ?= riscv64-unknown-elf-nm
ISS_QEMU_FLAGS := -cpu rv64i -one-insn-per-tb -d in_asm,cpu,nochain
ISS_TIMEOUT    ?= 120
ISS_TB_CONFIG  := rv64
ISS_PROGRAMS   := $(CASES_DIRECTED) $(CASES_RANDOM)
ISS_LINK_FLAGS := $(CASES_RV64_FLAGS) $(filter-out -T $(CASES_DIR)/link.ld,$(CASES_COMMON_FLAGS)) \
                  -T $(CASES_DIR)/iss/link.ld
ISS_DEPS       := $(CASES_DIR)/iss/entry.S $(CASES_DIR)/iss/link.ld $(CASES_DEPS) $(ISS_DIR)/iss.mk

# One ISS run per program; the status file always ends up written ('exit N' or a FAIL
# reason), so that both results of the program can say why. The second link must keep every
# symbol of the core model's ELF at its address.
# $(call iss_run_rule,program,source)
define iss_run_rule
$(ISS_OUT)/$(1)/iss.status: $(2) $(CASES_OUT)/rv64/$(1).elf $(ISS_DEPS)
	@mkdir -p $$(@D)
	@dir=$$(@D); rm -f $$@ $$$$dir/qemu.log; \
	if ! command -v $(ISS_QEMU) > /dev/null; then \
	  echo "FAIL $(ISS_QEMU) not found" > $$@; \
	elif ! $(CASES_RISCV_CC) $(ISS_LINK_FLAGS) -o $$$$dir/iss.elf $(2) $(CASES_DIR)/iss/entry.S > $$$$dir/link.log 2>&1; then \
	  echo "FAIL ISS link (see $$$$dir/link.log)" > $$@; \
	elif ! diff <($(ISS_NM) $(CASES_OUT)/rv64/$(1).elf) \
	            <($(ISS_NM) $$$$dir/iss.elf | grep -v ' _iss_start$$$$') > $$$$dir/layout.diff 2>&1; then \
	  echo "FAIL the ISS link moved a symbol (see $$$$dir/layout.diff)" > $$@; \
	else \
	  timeout $(ISS_TIMEOUT) $(ISS_QEMU) $(ISS_QEMU_FLAGS) -D $$$$dir/qemu.log $$$$dir/iss.elf > $$$$dir/qemu.out 2>&1; \
	  echo "exit $$$$?" > $$@; \
	fi
endef
$(foreach program,$(CASES_DIRECTED),$(eval $(call iss_run_rule,$(program),$(CASES_DIR)/$(program).S)))
$(foreach program,$(CASES_RANDOM),$(eval $(call iss_run_rule,$(program),$(CASES_OUT)/gen/$(program).S)))

# The testbench's clean program run with tready high, so that no record is dropped.
# $(call iss_test_rule,program,stages)
define iss_test_rule
TEST_RESULTS += $(RESULTS)/iss/$(1)_s$(2).result
$(RESULTS)/iss/$(1)_s$(2).result: $(TB_BUILD)/$(ISS_TB_CONFIG)/build.status $(CASES_OUT)/rv64/$(1).elf \
    $(ISS_OUT)/$(1)/iss.status $(ISS_DIR)/iss_compare.py
	@mkdir -p $$(@D) $(LOGS)/iss
	@log=$(LOGS)/iss/$(1)_s$(2).log; retire=$(ISS_OUT)/$(1)/retire_s$(2).txt; rm -f $$$$retire; \
	if [ "$$$$(cat $(TB_BUILD)/$(ISS_TB_CONFIG)/build.status)" != PASS ]; then \
	  cp $(TB_BUILD)/$(ISS_TB_CONFIG)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif ! timeout $(TB_TIMEOUT) $(TB_BUILD)/$(ISS_TB_CONFIG)/Vtb_top +verilator+rand+reset+2 +verilator+seed+$(2) \
	       +verilator+coverage+file+$(ISS_OUT)/$(1)/coverage_s$(2).dat \
	       +elf=$(CASES_OUT)/rv64/$(1).elf +test=program +clean +stages=$(2) +mem_lat=3 +tready=high +seed=$(2) \
	       +retire_log=$$$$retire > $$$$log 2>&1 || ! grep -q "TEST PASSED" $$$$log; then \
	  echo "FAIL DUT run (exit, time-out or no TEST PASSED)" > $$@; \
	elif $(CASES_PYTHON) $(ISS_DIR)/iss_compare.py --elf $(CASES_OUT)/rv64/$(1).elf \
	       --iss-log $(ISS_OUT)/$(1)/qemu.log --iss-status $(ISS_OUT)/$(1)/iss.status \
	       --dut-log $$$$retire >> $$$$log 2>&1; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL comparison with the ISS ($$$$(grep -m1 'ISS COMPARE FAIL' $$$$log | cut -c19-))" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) iss/$(1)_s$(2)"
endef
$(foreach program,$(ISS_PROGRAMS),$(foreach stages,2 3,$(eval $(call iss_test_rule,$(program),$(stages)))))

.PHONY: iss
iss: $(filter $(RESULTS)/iss/%,$(TEST_RESULTS))
