# apron_axi_check top-level tests: one Verilator build per parameter set under
# $(BUILD)/axi_check/<config>/ and several runs of it, each writing
# $(RESULTS)/axi_check/<config>_<test>.result and its log in $(LOGS)/axi_check/<config>_<test>.log.
# The legal-traffic figure sums the random runs' transactions; the fault figure is the fault
# runs' table. `make axi-check-long` runs the long random runs outside `make test`.
# Included by the main Makefile.

AXI_CHECK_DIR     := tests/axi_check
AXI_CHECK_BUILD   := $(BUILD)/axi_check
AXI_CHECK_TIMEOUT ?= 300
AXI_CHECK_RTL     := $(shell grep -E '^rtl/.*\.v$$' rtl/apron_axi_check.f 2>/dev/null)
AXI_CHECK_SVA     := $(sort $(wildcard sva/apron_axi_check*.sv sva/apron_axil_slave*_sva.sv))
AXI_CHECK_TB_SV   := $(AXI_CHECK_DIR)/axi_rules_pkg.sv $(AXI_CHECK_DIR)/axi_traffic_pkg.sv \
                     $(AXI_CHECK_DIR)/axi_check_ref_pkg.sv $(AXI_CHECK_DIR)/tb_axi_check.sv
AXI_CHECK_VFLAGS  := --build-jobs 4 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

# Parameter sets: ADDR_W 32 and 64, DATA_W 32, 64 and 128, ID_W 1, 4 and 8, MAX_WRITES and
# MAX_READS 1 and 16 (and unequal); and the default parameters, for the synchronisation tests.
AXI_CHECK_CONFIGS := a32_d32_i1_m1 a64_d128_i8_m16 a64_d64_i4_w1r16 a32_d64_i4_m4
AXI_CHECK_PARAMS_a32_d32_i1_m1    := -GADDR_W=32 -GDATA_W=32 -GID_W=1 -GMAX_WRITES=1 -GMAX_READS=1
AXI_CHECK_PARAMS_a32_d64_i4_m4    := -GADDR_W=32 -GDATA_W=64 -GID_W=4 -GMAX_WRITES=4 -GMAX_READS=4
AXI_CHECK_PARAMS_a64_d128_i8_m16  := -GADDR_W=64 -GDATA_W=128 -GID_W=8 -GMAX_WRITES=16 -GMAX_READS=16
AXI_CHECK_PARAMS_a64_d64_i4_w1r16 := -GADDR_W=64 -GDATA_W=64 -GID_W=4 -GMAX_WRITES=1 -GMAX_READS=16

# The build always leaves a status file, so that every run can write its result.
$(AXI_CHECK_BUILD)/%/build.status: $(AXI_CHECK_RTL) $(AXI_CHECK_SVA) $(AXI_CHECK_TB_SV) $(AXI_CHECK_DIR)/axi_check.mk \
                                 $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; rm -f $@ $(@D)/Vtb_axi_check; \
	if $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(AXI_CHECK_VFLAGS) $(AXI_CHECK_PARAMS_$*) --top-module tb_axi_check \
	     -Mdir $(@D)/obj -o Vtb_axi_check $(AXI_CHECK_RTL) $(AXI_CHECK_SVA) $(AXI_CHECK_TB_SV) > $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_axi_check $(@D)/Vtb_axi_check && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "axi_check build $*: $$(cat $@)"

# $(call axi_check_test,config,name,plusargs[,list]): list is TEST_RESULTS (make test) or
# AXI_CHECK_LONG_RESULTS (make axi-check-long)
axi_check_test = $(call axi_check_test_rule,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(or $(strip $(4)),TEST_RESULTS))
define axi_check_test_rule
$(4) += $(RESULTS)/axi_check/$(1)_$(2).result
$(RESULTS)/axi_check/$(1)_$(2).result: $(AXI_CHECK_BUILD)/$(1)/build.status
	@mkdir -p $$(@D) $(LOGS)/axi_check
	@log=$(LOGS)/axi_check/$(1)_$(2).log; \
	if [ "$$$$(cat $(AXI_CHECK_BUILD)/$(1)/build.status)" != PASS ]; then \
	  cp $(AXI_CHECK_BUILD)/$(1)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(AXI_CHECK_TIMEOUT) $(AXI_CHECK_BUILD)/$(1)/Vtb_axi_check +verilator+rand+reset+2 \
	       +verilator+coverage+file+$$(@:.result=.dat) +verilator+seed+$(words $(TEST_RESULTS)) $(3) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) axi_check/$(1)_$(2)"
endef

AXI_CHECK_LONG_RESULTS :=

# ---- per parameter set: legal random traffic (with port resets and system resets in
# operation, and with slow handshakes), one injected fault of every rule, the registers and
# their bus errors, stress (more requests in flight than tracked, corrupted pins, time-outs,
# configuration changes, resets), and the counts' limits
# $(call axi_check_config_tests,config,seed digit,legal transactions,list)
define axi_check_config_tests
$(eval $(call axi_check_test,$(1),legal,+test=legal +seed=$(2)1 +txns=$(3),$(4)))
$(eval $(call axi_check_test,$(1),legal_resets,+test=legal +seed=$(2)2 +txns=$(3) +reset_rate=4,$(4)))
$(eval $(call axi_check_test,$(1),legal_slow,+test=legal +seed=$(2)3 +txns=5000 +ready_rate=20 +valid_rate=40,$(4)))
$(eval $(call axi_check_test,$(1),faults,+test=faults +seed=$(2)4,$(4)))
$(eval $(call axi_check_test,$(1),registers,+test=registers +seed=$(2)5,$(4)))
$(eval $(call axi_check_test,$(1),stress,+test=stress +seed=$(2)6 +txns=40000 +reset_rate=6 +corrupt_rate=4,$(4)))
$(eval $(call axi_check_test,$(1),limits,+test=limits +seed=$(2)7,$(4)))
endef
$(eval $(call axi_check_config_tests,a32_d32_i1_m1,1,25000,TEST_RESULTS))
$(eval $(call axi_check_config_tests,a64_d128_i8_m16,2,25000,TEST_RESULTS))
# outside `make test`: the third parameter set and long random runs of every set
$(eval $(call axi_check_config_tests,a64_d64_i4_w1r16,3,100000,AXI_CHECK_LONG_RESULTS))
$(eval $(call axi_check_test,a32_d32_i1_m1,long,+test=legal +seed=17 +txns=400000 +reset_rate=1,AXI_CHECK_LONG_RESULTS))
$(eval $(call axi_check_test,a64_d128_i8_m16,long,+test=legal +seed=27 +txns=400000 +reset_rate=1,AXI_CHECK_LONG_RESULTS))
$(eval $(call axi_check_test,a32_d32_i1_m1,stress_long,+test=stress +seed=18 +txns=400000 +reset_rate=3 +corrupt_rate=3,AXI_CHECK_LONG_RESULTS))
$(eval $(call axi_check_test,a64_d128_i8_m16,stress_long,+test=stress +seed=28 +txns=400000 +reset_rate=3 +corrupt_rate=3,AXI_CHECK_LONG_RESULTS))

# ---- per parameter set: synchronisation. The checker's reset alone amid legal traffic with
# writes and reads in flight (rst_n low 1, 2 and 3 cycles; with RESP_TIMEOUT 0 and set, which
# sets the quiet run), then the quiet run's exact length; more transactions in flight than a
# pending count holds; legal random traffic with checker resets alone and with the port.
# $(call axi_check_sync_tests,config,seed digit,legal transactions,list)
define axi_check_sync_tests
$(eval $(call axi_check_test,$(1),sync_reset1,+test=sync_reset +seed=$(2)8 +rst_cycles=1,$(4)))
$(eval $(call axi_check_test,$(1),sync_reset2,+test=sync_reset +seed=$(2)9 +rst_cycles=2,$(4)))
$(eval $(call axi_check_test,$(1),sync_reset3,+test=sync_reset +seed=$(2)10 +rst_cycles=3 +pre_cycles=1500 +post_cycles=4000,$(4)))
$(eval $(call axi_check_test,$(1),sync_reset_timeout,+test=sync_reset +seed=$(2)11 +rst_cycles=2 +resp_timeout=20000,$(4)))
$(eval $(call axi_check_test,$(1),paused_counts,+test=paused_counts +seed=$(2)12,$(4)))
$(eval $(call axi_check_test,$(1),legal_alone_resets,+test=legal +seed=$(2)13 +txns=$(3) +reset_rate=4 +alone_rate=50,$(4)))
endef
$(eval $(call axi_check_sync_tests,a32_d32_i1_m1,1,25000,TEST_RESULTS))
$(eval $(call axi_check_sync_tests,a64_d128_i8_m16,2,25000,TEST_RESULTS))
$(eval $(call axi_check_sync_tests,a64_d64_i4_w1r16,3,100000,AXI_CHECK_LONG_RESULTS))
# The default parameters, a build of their own: outside `make test`, for its time.
$(eval $(call axi_check_sync_tests,a32_d64_i4_m4,4,25000,AXI_CHECK_LONG_RESULTS))

# ---- per parameter set: the sync wait's corners. A quiet run broken in its last cycle by one
# VALID of one channel (QUIET 256 and 37); QUIET 1, RESP_TIMEOUT raised in a run, reporting off
# in a run; QUIET 65,535; the exact cycles of STATUS and of the first judged beat; port and
# checker resets across the modes; rules judged in the wait with their capture; statistics;
# transactions across the checker's reset (the known limits); random traffic with quiet runs.
# $(call axi_check_sync_corner_tests,config,seed digit,random cycles,list)
define axi_check_sync_corner_tests
$(eval $(call axi_check_test,$(1),sync_one_channel,+test=sync_one_channel +seed=$(2)14,$(4)))
$(eval $(call axi_check_test,$(1),sync_one_channel_rt,+test=sync_one_channel +seed=$(2)15 +resp_timeout=37,$(4)))
$(eval $(call axi_check_test,$(1),sync_quiet_len,+test=sync_quiet_len +seed=$(2)16,$(4)))
$(eval $(call axi_check_test,$(1),sync_quiet_max,+test=sync_quiet_max +seed=$(2)17,$(4)))
$(eval $(call axi_check_test,$(1),sync_status_edges,+test=sync_status_edges +seed=$(2)18,$(4)))
$(eval $(call axi_check_test,$(1),sync_port_reset,+test=sync_port_reset +seed=$(2)19,$(4)))
$(eval $(call axi_check_test,$(1),sync_judged,+test=sync_judged +seed=$(2)20,$(4)))
$(eval $(call axi_check_test,$(1),sync_stats,+test=sync_stats +seed=$(2)21,$(4)))
$(eval $(call axi_check_test,$(1),sync_known_limits,+test=sync_known_limits +seed=$(2)22,$(4)))
$(eval $(call axi_check_test,$(1),sync_random,+test=sync_random +seed=$(2)23 +txns=$(3),$(4)))
endef
$(eval $(call axi_check_sync_corner_tests,a32_d32_i1_m1,1,100000,TEST_RESULTS))
$(eval $(call axi_check_sync_corner_tests,a64_d128_i8_m16,2,100000,TEST_RESULTS))
$(eval $(call axi_check_sync_corner_tests,a64_d64_i4_w1r16,3,1000000,AXI_CHECK_LONG_RESULTS))
$(eval $(call axi_check_sync_corner_tests,a32_d64_i4_m4,4,1000000,AXI_CHECK_LONG_RESULTS))

# The figures, from the logs of the runs: legal transactions checked with no false error, and
# every rule's injected fault, flagged with its rule, and how many cycles after the pins.
AXI_CHECK_RESULTS := $(filter $(RESULTS)/axi_check/%,$(TEST_RESULTS))
.PHONY: axi-check axi-check-figures axi-check-long
axi-check: $(AXI_CHECK_RESULTS)
	@$(MAKE) --no-print-directory BUILD=$(BUILD) axi-check-figures

axi-check-figures:
	@for result in $(AXI_CHECK_RESULTS) $(wildcard $(AXI_CHECK_LONG_RESULTS)); do \
	  echo "$$(cut -d' ' -f1 $$result 2>/dev/null || echo MISSING) $${result#$(RESULTS)/}"; \
	done; \
	for log in $(LOGS)/axi_check/*_faults.log; do \
	  [ -f $$log ] || continue; \
	  echo "$$(basename $$log .log): $$(grep -h 'figure: faults flagged' $$log | sed 's/.*figure: //')"; \
	done; \
	grep -h "figure: legal transactions" $(LOGS)/axi_check/*.log 2>/dev/null \
	  | awk '{n += $$5} END {print "legal transactions with no error, all runs: " n+0}'

axi-check-long: $(AXI_CHECK_LONG_RESULTS)
	@for result in $^; do echo "$$(cut -d' ' -f1 $$result) $${result#$(RESULTS)/}"; done
