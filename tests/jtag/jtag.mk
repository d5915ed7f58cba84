# apron_jtag top-level tests: one Verilator build under $(BUILD)/jtag/default/ and several runs of it
# (directed and random, at TCK from clk/2 to slower, random phases), each writing
# $(RESULTS)/jtag/<name>.result and its log in $(LOGS)/jtag/<name>.log. `make jtag-long` runs
# longer random runs outside `make test`. Included by the main Makefile.

JTAG_DIR      := tests/jtag
JTAG_BUILD    := $(BUILD)/jtag
JTAG_TIMEOUT  ?= 300
JTAG_RTL      := $(sort $(shell grep -hE '^rtl/.*\.v$$' rtl/apron_jtag.f rtl/apron_watch.f 2>/dev/null))
JTAG_SVA      := $(sort $(wildcard sva/apron_jtag*.sv sva/apron_sync_handshake*_sva.sv \
                   sva/apron_watch*_sva.sv sva/apron_axil_slave*_sva.sv))
JTAG_TB_SV    := $(JTAG_DIR)/jtag_tb_pkg.sv $(JTAG_DIR)/jtag_ref_pkg.sv $(JTAG_DIR)/jtag_tb_if.sv \
                 $(JTAG_DIR)/jtag_tb_driver.sv $(JTAG_DIR)/jtag_tb_core.sv $(JTAG_DIR)/tb_jtag.sv
# Unoptimised, the build takes a third of the time of -O1 and each run a few seconds more.
JTAG_VFLAGS   := --build-jobs 4 --timescale 1ps/1ps -Wno-ZERODLY -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

# Parameter sets: the default in `make test`; the wide one (ADDR_W 64, NUM_TRIG 8, another
# IDCODE) in `make jtag-long` only, to keep `make test` to one build.
JTAG_PARAMS_default :=
JTAG_PARAMS_wide    := -GADDR_W=64 -GNUM_TRIG=8 -GIDCODE=1522273795

# The build always leaves a status file, so that every run can write its result.
$(JTAG_BUILD)/%/build.status: $(JTAG_RTL) $(JTAG_SVA) $(JTAG_TB_SV) $(JTAG_DIR)/jtag.mk $(VLRT)
	@mkdir -p $(@D)/obj
	@log=$(@D)/build.log; rm -f $@ $(@D)/Vtb_jtag; \
	if $(VERILATOR) $(VFLAGS) $(COV_VFLAGS) $(TEST_BUILD_VFLAGS) $(JTAG_VFLAGS) $(JTAG_PARAMS_$*) --top-module tb_jtag -Mdir $(@D)/obj \
	     -o Vtb_jtag $(JTAG_RTL) $(JTAG_SVA) $(JTAG_TB_SV) > $$log 2>&1 \
	   && cp $(@D)/obj/Vtb_jtag $(@D)/Vtb_jtag && rm -rf $(@D)/obj; then \
	  echo PASS > $@; \
	else \
	  echo FAIL > $@; \
	fi; \
	echo "jtag build $*: $$(cat $@)"

# $(call jtag_test,name,plusargs,seed[,config]): a run in `make test`; jtag_long_test: one
# outside it
define jtag_run_rule
$(RESULTS)/jtag/$(1).result: $(JTAG_BUILD)/$(4)/build.status
	@mkdir -p $$(@D) $(LOGS)/jtag
	@log=$(LOGS)/jtag/$(1).log; \
	if [ "$$$$(cat $(JTAG_BUILD)/$(4)/build.status)" != PASS ]; then \
	  cp $(JTAG_BUILD)/$(4)/build.log $$$$log 2>/dev/null; echo "FAIL build error" > $$@; \
	elif timeout $(JTAG_TIMEOUT) $(JTAG_BUILD)/$(4)/Vtb_jtag +verilator+rand+reset+2 \
	       +verilator+coverage+file+$$(@:.result=.dat) +verilator+seed+$(3) $(2) > $$$$log 2>&1 \
	     && grep -q "TEST PASSED" $$$$log; then \
	  echo PASS > $$@; \
	else \
	  echo "FAIL run (exit, time-out or no TEST PASSED)" > $$@; \
	fi; \
	echo "$$$$(cut -d' ' -f1 $$@) jtag/$(1)"
endef
define jtag_test
TEST_RESULTS += $(RESULTS)/jtag/$(1).result
$(eval $(call jtag_run_rule,$(1),$(2),$(3),default))
endef
define jtag_long_test
JTAG_LONG_RESULTS += $(RESULTS)/jtag/$(1).result
$(eval $(call jtag_run_rule,$(1),$(2),$(3),$(4)))
endef

# TCK half periods in ps (clk is 25 ns): 25000 is TCK = clk/2, twice the specification's fastest
# (clk/4), so the random runs stress the crossings beyond it; 50000 is clk/4.
$(eval $(call jtag_test,directed_fast,+test=directed +seed=11 +tck_half_min=25000 +tck_half_max=27000,11))
$(eval $(call jtag_test,directed_slow,+test=directed +seed=12 +tck_half_min=37000 +tck_half_max=90000 +halt_lat=20,12))
$(eval $(call jtag_test,random_fast,+test=random +seed=21 +ops=250 +tck_half_min=25000 +tck_half_max=30000,21))
$(eval $(call jtag_test,random_mixed,+test=random +seed=22 +ops=250 +tck_half_min=25000 +tck_half_max=70000 +halt_lat=12,22))
$(eval $(call jtag_test,random_slow,+test=random +seed=23 +ops=200 +tck_half_min=60000 +tck_half_max=160000 +halt_lat=3,23))
# clk-side resets near a crossing, at a fixed TCK (clk/4, then clk/5) and several phases (ps):
# a BUS response or a status snapshot on its way to the tck side. In the BUS sweep a phase also
# stretches the TCK period after the update, so that the phases cover a whole TCK period.
JTAG_PHASES_4 := +phase0=300 +phase1=31550 +phase2=62800 +phase3=94050 +phase4=24700 +phase5=12500
JTAG_PHASES_5 := +phase0=1000 +phase1=34000 +phase2=67000 +phase3=100000
$(eval $(call jtag_test,bus_reset_sweep_4,+test=bus_reset_sweep +seed=51 +tck_half_min=50000 $(JTAG_PHASES_4),51))
$(eval $(call jtag_test,bus_reset_sweep_5,+test=bus_reset_sweep +seed=52 +tck_half_min=62500 $(JTAG_PHASES_5),52))
$(eval $(call jtag_test,status_reset_sweep_4,+test=status_reset_sweep +seed=53 +tck_half_min=50000 $(JTAG_PHASES_4),53))
$(eval $(call jtag_test,status_reset_sweep_5,+test=status_reset_sweep +seed=54 +tck_half_min=62500 $(JTAG_PHASES_5),54))
# Refusal windows ("Handshake timing", "Resets"): a BUS start 0 to 8 tck edges after BUSY falls,
# BUS and RUNCTL updates 0 to 8 tck edges after LINK_UP rises after a clk-side and a tck-side
# reset, at TCK = clk/4 and clk/7, several phases (ps) of TCK against clk.
JTAG_WINDOW_PHASES_4 := +phase0=300 +phase1=6550 +phase2=12800 +phase3=19050
JTAG_WINDOW_PHASES_7 := +phase0=1000 +phase1=9000 +phase2=17000
$(eval $(call jtag_test,busy_window_4,+test=busy_window +seed=61 +tck_half_min=50000 $(JTAG_WINDOW_PHASES_4),61))
$(eval $(call jtag_test,busy_window_7,+test=busy_window +seed=62 +tck_half_min=87500 $(JTAG_WINDOW_PHASES_7),62))
$(eval $(call jtag_test,link_window_4,+test=link_window +seed=63 +tck_half_min=50000 $(JTAG_WINDOW_PHASES_4),63))
$(eval $(call jtag_test,link_window_7,+test=link_window +seed=64 +tck_half_min=87500 $(JTAG_WINDOW_PHASES_7),64))

# Longer random runs, outside `make test`: make jtag-long
JTAG_LONG_RESULTS :=
JTAG_LONG_HALF_31 := 27000
JTAG_LONG_HALF_32 := 40000
JTAG_LONG_HALF_33 := 80000
JTAG_LONG_HALF_34 := 160000
$(foreach seed,31 32 33 34,$(eval $(call jtag_long_test,long_$(seed),\
  +test=random +seed=$(seed) +ops=3000 +tck_half_min=25000 +tck_half_max=$(JTAG_LONG_HALF_$(seed)) \
  +halt_lat=$(seed) +time_limit_us=2000000,$(seed),default)))
$(eval $(call jtag_long_test,wide_directed,+test=directed +seed=41 +tck_half_min=25000 +tck_half_max=60000,41,wide))
$(foreach seed,42 43,$(eval $(call jtag_long_test,wide_$(seed),\
  +test=random +seed=$(seed) +ops=2000 +tck_half_min=25000 +tck_half_max=90000 +halt_lat=9 \
  +time_limit_us=2000000,$(seed),wide)))

.PHONY: jtag jtag-long
jtag: $(filter $(RESULTS)/jtag/%,$(TEST_RESULTS))
jtag-long: JTAG_TIMEOUT = 3000
jtag-long: $(JTAG_LONG_RESULTS)

# The handshake's two-clock proof (formal/jtag/sync_handshake.sby), outside `make formal` until
# the JTAG block joins it: make formal-sync-handshake. Each task's verdict in
# $(BUILD)/formal/sync_handshake.verdict; the target fails unless each prove task is PROVEN and
# each cover task reaches every cover.
JTAG_FORMAL_PREFIX := $(abspath $(BUILD))/formal/sync_handshake

.PHONY: formal-sync-handshake
formal-sync-handshake:
	@mkdir -p $(dir $(JTAG_FORMAL_PREFIX)); prefix=$(JTAG_FORMAL_PREFIX); verdict=$$prefix.verdict; \
	rm -rf $${prefix}_* $$verdict; \
	( cd formal/jtag && TMPDIR=/tmp $(SBY) -f -j 2 --prefix $$prefix sync_handshake.sby ) > $$prefix.log 2>&1; rc=$$?; \
	for task in $$(cd formal/jtag && $(SBY) --dumptasks sync_handshake.sby); do \
	  workdir=$${prefix}_$$task; status=MISSING; \
	  [ -s $$workdir/status ] && status=$$(cut -d' ' -f1 $$workdir/status); \
	  mode=$$(awk '$$1 == "mode" {print $$2; exit}' $$workdir/config.sby 2>/dev/null); \
	  failed=$$(grep -ho 'failed assertion [^ ]*' $$workdir/logfile.txt 2>/dev/null | head -1); \
	  if [ "$$status" = PASS ] && [ "$$mode" = prove ]; then echo "PROVEN sync_handshake $$task"; \
	  elif [ "$$status" = PASS ] && [ "$$mode" = cover ]; then echo "COVERED sync_handshake $$task"; \
	  else echo "FAILED: sync_handshake $$task ($$status, mode $$mode$${failed:+, $$failed}) log: $$workdir/logfile.txt"; fi; \
	done > $$verdict; \
	[ $$rc -eq 0 ] || echo "FAILED: sync_handshake (sby exit $$rc) log: $$prefix.log" >> $$verdict; \
	cat $$verdict; ! grep -q '^FAILED' $$verdict
