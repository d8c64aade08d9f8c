# ============================================================================
# harness.mk : top-level testbench build and run rules
# ============================================================================

DV_HARNESS_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
DV_ROOT        ?= $(abspath $(DV_HARNESS_DIR)/../..)

# The tool settings name the simulator command, unless the caller did.
ifndef SIM_VERILATE
-include $(DV_ROOT)/tools/flow.mk
endif

# ----------------------------------------------------------------------------
# Simulator commands
# ----------------------------------------------------------------------------
# DV_SIM=sim uses the project simulator front end, DV_SIM=verilator plain
# Verilator (line coverage). The front end takes Verilator's options.
DV_SIM          ?= sim
SIM_VERILATE    ?= verilator
VERILATOR       ?= verilator
DV_VERILATE      = $(if $(filter verilator,$(DV_SIM)),$(VERILATOR),$(SIM_VERILATE))

DV_BUILD        ?= $(DV_ROOT)/build/dv/$(DV_SIM)
DV_JOBS         ?= 4
DV_SEED         ?= 1
DV_RAND_RESET   ?= 1
DV_PYTHON       ?= /usr/bin/python3
DV_CASES        := $(DV_ROOT)/dv/tests/cases

DV_CXXFLAGS     ?= -std=c++17 -O2
# Under plain Verilator, small output files at -O1 build three times faster
# than the defaults and run about as fast. The simulator compiles the design
# itself and passes only the harness to the C++ compiler, so OPT_FAST,
# OPT_SLOW and --output-split do not change its run time (see tools/).
DV_VFLAGS       ?= --cc --exe --build -j $(DV_JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
                   --x-assign unique --x-initial unique --top-module rbt_top --output-split 3000 \
                   -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
DV_EXTRA_VFLAGS ?=
# sources read after the design, such as bound cover points
DV_EXTRA_SOURCES ?=
DV_PLUSARGS     ?=
DV_RUN_FLAGS     = +seed=$(DV_SEED) +verilator+seed+$(DV_SEED) \
                   $(if $(filter 1,$(DV_RAND_RESET)),+verilator+rand+reset+2) $(DV_PLUSARGS)

DV_SOURCES      := $(addprefix $(DV_HARNESS_DIR)/,tb_main.cpp tb_tests.cpp tb_env.cpp tb_mac.cpp \
                     tb_model.cpp tb_scoreboard.cpp tb_frame.cpp tb_pcap.cpp admit_model.cpp \
                     test_admission.cpp test_regs.cpp test_rate.cpp test_psfp.cpp test_frer.cpp \
                     tb_sched_model.cpp test_gates.cpp test_live.cpp test_stats.cpp \
                     test_rules.cpp)
DV_SOURCES      += $(DV_HARNESS_DIR)/test_closure.cpp
DV_SOURCES      += $(DV_HARNESS_DIR)/test_fixes_sched.cpp
DV_SOURCES      += $(DV_HARNESS_DIR)/test_corners.cpp
DV_SOURCES      += $(DV_HARNESS_DIR)/test_fixes_gates.cpp
DV_SOURCES      += $(DV_HARNESS_DIR)/test_fixes_stop.cpp
DV_SOURCES      += $(DV_HARNESS_DIR)/test_gate_move.cpp
DV_SOURCES      += $(DV_HARNESS_DIR)/test_gate_step.cpp
DV_SOURCES      += $(DV_HARNESS_DIR)/test_gate_short.cpp
DV_HEADERS      := $(wildcard $(DV_HARNESS_DIR)/*.h) $(DV_ROOT)/include/rbt_regs.h
DV_RTL_DIR      ?= $(DV_ROOT)/rtl
DV_RTL          := $(wildcard $(DV_RTL_DIR)/*/*.sv $(DV_RTL_DIR)/*.sv $(DV_RTL_DIR)/*.f)

DV_DEFINES_full      := -DTB_FRER_EN=1 -DTB_PREEMPT_EN=1
DV_DEFINES_nofrer    := -DTB_FRER_EN=0 -DTB_PREEMPT_EN=1
DV_DEFINES_nopreempt := -DTB_FRER_EN=1 -DTB_PREEMPT_EN=0

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# The longest tests come first, so that they start before the short ones.
TOP_TESTS := $(addprefix uc1_live_,0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19) uc1_sgate_edges $(addprefix admission_latency_,0 1 2) overload regs_map $(addprefix admission_random_,0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19) \
             line_rate_mix line_rate_1522 cut_through_rate_1g line_rate_64 line_rate_streams \
             cut_through_contention cut_through_rate_10g \
             frer_radio frer_recovery psfp_gates psfp_meter_change psfp_gate_edges psfp_meter \
             smoke line_rate flood_multicast streams table_1024 bad_frames \
             tx_backpressure reset_midtraffic regs_basic builds cut_through_latency edit_rewrite \
             frer_generation time_step admission_directed \
             psfp_oversize frer_buffer_refusal \
             gate_schedule_random gate_swap_directed gate_guard_band gate_time_step \
             cbs_shaping cbs_gate_frozen preempt_hold hold_nopreempt \
             stats_drops stats_psfp stats_frer stats_admission \
             stats_drops_nofrer stats_psfp_nofrer stats_frer_nofrer \
             stats_drops_nopreempt stats_psfp_nopreempt stats_admission_nopreempt \
             psfp_gate_change gate_min_interval
TOP_TESTS += sgate_edges_busy sgate_edges_restart cut_through_abort gate_change_lead read_wait read_wait_fanout
TOP_TESTS += corner_sgate_restart corner_swap_guard corner_table_race
TOP_TESTS += guard_pending_change cut_through_window sdu_discard admission_gate_off admission_wide_bound gate_enable_lock
TOP_TESTS += list_bank_read gate_edges_change_a gate_edges_change_b gate_edges_change_c hold_cut_entry_a hold_cut_entry_b gate_jump
TOP_TESTS += cut_through_stop_10g cut_through_stop_1g_a cut_through_stop_1g_b admission_lock_race cut_through_idle_after_drop
TOP_TESTS += gate_move_a gate_move_b gate_move_c gate_move_d gate_move_e
TOP_TESTS += gate_step_change_a gate_step_change_b guard_change_lead
TOP_TESTS += gate_short_a gate_short_b gate_short_c gate_short_d gate_short_e

# The statistics tests also run on the reduced builds, each under its own
# name, so that every run stays short.
STATS_NOFRER    := $(addprefix run-top-test-stats_,drops_nofrer psfp_nofrer frer_nofrer)
STATS_NOPREEMPT := $(addprefix run-top-test-stats_,drops_nopreempt psfp_nopreempt admission_nopreempt)

# The tests of stream gate edges, the aborted cut-through charge, the list
# change lead and the reader wait also run on both reduced builds.
CLOSURE_TESTS   := sgate_edges_busy sgate_edges_restart cut_through_abort gate_change_lead read_wait
TOP_TESTS       += $(addsuffix _nofrer,$(CLOSURE_TESTS)) $(addsuffix _nopreempt,$(CLOSURE_TESTS))
STATS_NOFRER    += $(addprefix run-top-test-,$(addsuffix _nofrer,$(CLOSURE_TESTS)))
STATS_NOPREEMPT += $(addprefix run-top-test-,$(addsuffix _nopreempt,$(CLOSURE_TESTS)))

DV_BIN = $(DV_BUILD)/$(1)/Vrbt_top

# Runs test $(1) on build $(2) and leaves its log in the run folder. The last
# line is always TEST PASSED or TEST FAILED, even when the binary crashes.
define dv_run
	@mkdir -p $(DV_BUILD)/runs/$(2)/$(1)
	@log=$(DV_BUILD)/runs/$(2)/$(1)/log.txt; status=0; \
	cd $(DV_ROOT) && $(call DV_BIN,$(2)) +test=$(1) +variant=$(2) +out=$(DV_BUILD)/runs/$(2)/$(1) \
	  +cases=$(DV_CASES) $(DV_RUN_FLAGS) > $$log 2>&1 || status=$$?; \
	cat $$log; \
	if [ $$status -ne 0 ]; then \
	  tail -n 1 $$log | grep -q '^TEST FAILED' || echo "TEST FAILED: exit status $$status"; \
	elif ! tail -n 1 $$log | grep -q '^TEST PASSED'; then \
	  echo "TEST FAILED: no verdict"; status=1; \
	fi; \
	exit $$status
endef

.PHONY: top-tests dv-build dv-cases run-top-test-builds run-top-test-hold_nopreempt $(STATS_NOFRER) \
        $(STATS_NOPREEMPT)

$(DV_BUILD)/%/Vrbt_top: $(DV_SOURCES) $(DV_HEADERS) $(DV_RTL)
	@mkdir -p $(DV_BUILD)/$*
	$(DV_VERILATE) $(DV_VFLAGS) $(DV_EXTRA_VFLAGS) -F $(DV_RTL_DIR)/rbt_$*.f $(DV_EXTRA_SOURCES) $(DV_SOURCES) --Mdir $(DV_BUILD)/$* \
	  -CFLAGS "$(DV_CXXFLAGS) -I$(DV_ROOT)/include -I$(DV_HARNESS_DIR) $(DV_DEFINES_$*)" \
	  > $(DV_BUILD)/$*/build.log 2>&1 || { tail -n 40 $(DV_BUILD)/$*/build.log; exit 1; }

dv-build: $(call DV_BIN,full) $(call DV_BIN,nofrer) $(call DV_BIN,nopreempt)

run-top-test-builds: $(call DV_BIN,nofrer) $(call DV_BIN,nopreempt)
	@status=0; \
	for variant in nofrer nopreempt; do \
	  for test in smoke line_rate edit_rewrite; do \
	    $(MAKE) --no-print-directory -f $(DV_HARNESS_DIR)/harness.mk dv-run-one \
	      DV_ONE_TEST=$$test DV_ONE_VARIANT=$$variant || status=1; \
	  done; \
	done; \
	if [ $$status -eq 0 ]; then echo "TEST PASSED"; else echo "TEST FAILED: a reduced build failed"; fi; \
	exit $$status

dv-run-one: $(call DV_BIN,$(DV_ONE_VARIANT))
	$(call dv_run,$(DV_ONE_TEST),$(DV_ONE_VARIANT))

$(STATS_NOFRER): run-top-test-%_nofrer: $(call DV_BIN,nofrer)
	$(call dv_run,$*,nofrer)

$(STATS_NOPREEMPT): run-top-test-%_nopreempt: $(call DV_BIN,nopreempt)
	$(call dv_run,$*,nopreempt)

run-top-test-%: $(call DV_BIN,full)
	$(call dv_run,$*,full)

# The preemption test also runs on the build without preemption, where hold
# must stay low and every frame must leave on the express channel.
run-top-test-hold_nopreempt: $(call DV_BIN,nopreempt)
	$(call dv_run,preempt_hold,nopreempt)

# Builds every variant first, so that make -jN runs the tests in parallel.
top-tests: dv-build
	@mkdir -p $(DV_BUILD)/results && rm -f $(DV_BUILD)/results/*
	@$(MAKE) --no-print-directory -f $(DV_HARNESS_DIR)/harness.mk $(addprefix dv-result-,$(TOP_TESTS))
	@failed=""; \
	for test in $(TOP_TESTS); do \
	  result=$$(cat $(DV_BUILD)/results/$$test); echo "$$result  $$test"; \
	  [ "$$result" = passed ] || failed="$$failed $$test"; \
	done; \
	if [ -z "$$failed" ]; then echo "TEST PASSED"; else echo "TEST FAILED:$$failed"; exit 1; fi

dv-result-%:
	@$(MAKE) --no-print-directory -f $(DV_HARNESS_DIR)/harness.mk run-top-test-$* \
	  > $(DV_BUILD)/results/$*.log 2>&1 && echo passed > $(DV_BUILD)/results/$* \
	  || echo failed > $(DV_BUILD)/results/$*

dv-cases:
	$(DV_PYTHON) $(DV_CASES)/gen_cases.py $(DV_CASES)
