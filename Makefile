# ============================================================================
# Makefile : lint, tests, proofs, synthesis and mutants of the bridge
# ============================================================================

.DEFAULT_GOAL := help

SHELL  := /bin/bash
ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD  := $(ROOT)/build
JOBS   ?= $(shell nproc)
PYTHON ?= python3

include $(ROOT)/tools/flow.mk
-include $(ROOT)/dv/harness/harness.mk

BUILDS := full nofrer nopreempt
README := $(firstword $(wildcard $(ROOT)/README.rst $(ROOT)/README.md) $(ROOT)/README.rst)

.PHONY: help ci lint elab test formal coverage synth synth-unit pnr equiv netlist-test mutants mutants-draw model clean

help:
	@echo "make ci                   lint, elab, test, coverage, formal and mutants, as CI runs them"
	@echo "make lint                 Verilator and slang on every build"
	@echo "make elab                 elaboration check on every build"
	@echo "make test                 unit and top-level tests"
	@echo "make formal               SymbiYosys proofs at small sizes"
	@echo "make coverage             line, branch and cover point coverage of every test"
	@echo "make synth                full-size synthesis, setup slow and hold fast"
	@echo "make synth-unit UNIT=x    one unit alone, setup only"
	@echo "make pnr [UNIT=x]         layout of every unit (or one), equivalence, report and netlist test"
	@echo "make pnr-report [UNIT=x]  figures of the layouts already run"
	@echo "make equiv [UNIT=x]       routed netlists against the RTL"
	@echo "make netlist-test         full netlist of make synth in one top-level test and from X"
	@echo "make mutants              run every mutant in dv/mutants/mutants.rst"
	@echo "make mutants-draw UNIT=x  add the mutants of unit x to the table"
	@echo "make model                model-check the Murphi models"

# Every step runs even after a failure, and the test count closes the output.
# The tests and the coverage runs share the job slots of one make, so the
# coverage builds compile while the simulator runs the tests. The test step
# holds that shared run, and the coverage step reads its databases.
CI_TIMES := $(BUILD)/ci-times.txt

ci:
	@mkdir -p $(BUILD); : > $(CI_TIMES); failed=""; \
	for step in lint elab test coverage formal mutants; do \
	  echo "---- $$step"; start=$$(date +%s); \
	  case $$step in \
	    test)     $(MAKE) --no-print-directory ci-runs; $(MAKE) --no-print-directory test-summary ;; \
	    coverage) $(MAKE) --no-print-directory coverage-report ;; \
	    *)        $(MAKE) --no-print-directory $$step ;; \
	  esac || failed="$$failed $$step"; \
	  printf '%-10s %6d s\n' $$step $$(( $$(date +%s) - start )) >> $(CI_TIMES); \
	done; \
	echo "---- ci"; cat $(CI_TIMES); \
	if [ -n "$$failed" ]; then echo "failed steps:$$failed"; else echo "every step passed"; fi; \
	tail -n 1 $(TEST_DIR)/summary.txt 2>/dev/null || echo "0 passed, 1 failed"; \
	[ -z "$$failed" ]

# Both result sets in one make, then the time at which each set was done.
# Every result rule records its failure in its result file, which the test
# summary and the coverage report read.
.PHONY: ci-runs
ci-runs:
	@rm -rf $(TEST_DIR) $(COVER_DIR); mkdir -p $(TEST_DIR) $(COVER_DIR); touch $(BUILD)/ci-runs.start
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_DIR)/top-build.stamp $(COVER_DIR)/model.stamp \
	  test-results coverage-results; status=$$?; \
	start=$$(stat -c %Y $(BUILD)/ci-runs.start); \
	for dir in $(TEST_DIR) $(COVER_DIR); do \
	  last=$$(find $$dir -name '*.result' -printf '%T@\n' | sort -n | tail -n 1); last=$${last:-$$start}; \
	  echo "$$(basename $$dir) runs done after $$(( $${last%.*} - start )) s"; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
LINT_DIR       := $(BUILD)/lint
VERILATOR_LINT := verilator --lint-only -Wall $(ROOT)/lint/waivers.vlt
SLANG_LINT     := slang -q -Werror $(addprefix -f ,$(wildcard $(ROOT)/lint/slang_waivers.f))
LINT_LISTS     := $(foreach b,$(BUILDS),rtl/rbt_$(b).f)
ASAP7_MODELS   := $(wildcard $(ROOT)/dv/macros/*.sv)
ifneq ($(wildcard $(ROOT)/rtl/rbt_asap7.f),)
LINT_LISTS     += rtl/rbt_asap7.f
endif

lint:
	@mkdir -p $(LINT_DIR); cd $(ROOT); status=0; \
	for list in $(LINT_LISTS); do \
	  name=$$(basename $$list .f); extra=""; \
	  [ $$name = rbt_asap7 ] && extra="$(ASAP7_MODELS)"; \
	  for tool in verilator slang; do \
	    log=$(LINT_DIR)/$$name.$$tool.log; \
	    if [ $$tool = verilator ]; then \
	      $(VERILATOR_LINT) -F $$list $$extra --top-module rbt_top > $$log 2>&1; rc=$$?; \
	      count=$$(grep -c '^%Warning' $$log); \
	    else \
	      $(SLANG_LINT) -F $$list $$extra --top rbt_top > $$log 2>&1; rc=$$?; \
	      count=$$(grep -c 'error:\|warning:' $$log); \
	    fi; \
	    if [ $$rc -ne 0 ]; then \
	      status=1; echo "lint $$name $$tool: $$count findings, exit $$rc"; \
	      grep -E '^%(Warning|Error)|(error|warning):' $$log | head -n 200; \
	    else \
	      echo "lint $$name $$tool: clean"; \
	    fi; \
	  done; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
ELAB_DIR   := $(BUILD)/elab
ELAB_LISTS := $(BUILDS) $(if $(wildcard $(ROOT)/rtl/rbt_asap7.f),asap7)

# The ASAP7 build reads the macro models as trusted sources.
elab:
	@mkdir -p $(ELAB_DIR); cd $(ROOT); status=0; \
	for build in $(ELAB_LISTS); do \
	  log=$(ELAB_DIR)/rbt_$$build.log; extra=""; \
	  [ $$build = asap7 ] && extra="$(foreach m,$(ASAP7_MODELS),$(ELAB_TRUSTED) $(m))"; \
	  if $(ELAB_CMD) --top rbt_top $$extra -F rtl/rbt_$$build.f > $$log 2>&1; then \
	    echo "elab rbt_$$build: clean"; \
	  else \
	    status=1; echo "elab rbt_$$build: refused"; cat $$log; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Every testbench dv/unit/<dir>/tb_<name>.sv runs with its own file list
# tb_<name>.f, or else the folder list tb.f. Top-level tests come from the
# testbench include. Results are collected after all have run.
TEST_DIR     := $(BUILD)/test
TEST_SEED    ?= 1
TEST_TIMEOUT ?= 600
UNIT_TESTS   := $(patsubst $(ROOT)/dv/unit/%.sv,%,$(wildcard $(ROOT)/dv/unit/*/tb_*.sv))
UNIT_RESULTS := $(foreach t,$(UNIT_TESTS),$(TEST_DIR)/unit/$(t).result)
TOP_RESULTS  := $(foreach t,$(TOP_TESTS),$(TEST_DIR)/top/$(t).result)
TEST_ENV     := SIM_UNIT_CMD='$(SIM_UNIT_CMD)' SIM_BUILD_CMD='$(SIM_BUILD_CMD)' \
                TEST_SEED=$(TEST_SEED) TEST_TIMEOUT=$(TEST_TIMEOUT) MAKE='$(MAKE)'

test:
	@rm -rf $(TEST_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) test-results
	@$(MAKE) --no-print-directory test-summary

.PHONY: test-results test-summary
test-results: $(UNIT_RESULTS) $(TOP_RESULTS)

test-summary:
	@set -o pipefail; $(PYTHON) $(ROOT)/dv/test_summary.py $(TEST_DIR) $(README) | tee $(TEST_DIR)/summary.txt

$(TEST_DIR)/unit/%.result:
	@$(TEST_ENV) $(ROOT)/dv/run_test.sh unit $* $@ $(ROOT)
	@echo "ran $* : $$(cat $@)"

# The top-level models are built once before any of their tests start,
# because parallel tests would otherwise build the same model together.
$(TEST_DIR)/top-build.stamp:
	@mkdir -p $(TEST_DIR)/top
	@if $(MAKE) --no-print-directory -f $(ROOT)/dv/harness/harness.mk dv-build \
	    > $(TEST_DIR)/top/build.log 2>&1; then echo ok > $@; else echo failed > $@; fi

$(TEST_DIR)/top/%.result: $(TEST_DIR)/top-build.stamp
	@if grep -q ok $<; then \
	  $(TEST_ENV) $(ROOT)/dv/run_test.sh top $* $@ $(ROOT); \
	else \
	  cp $(TEST_DIR)/top/build.log $(@:.result=.log); \
	  echo "build top-level models do not build" > $@; \
	fi
	@echo "ran $* : $$(cat $@)"

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------
# Each proof is a script in dv/formal, with its task after a colon. Mode and
# depth are read from the script. Only a pass counts, so a refuted, undecided
# or timed-out proof fails the target.
FORMAL_DIR     := $(BUILD)/formal
FORMAL_TIMEOUT ?= 300
FORMAL_PROOFS  := fv_fifo fv_rr_arbiter fv_buf_cells:count fv_buf_cells:own fv_buf_queue \
                  fv_slot_arb:write fv_slot_arb:read

formal:
	@rm -rf $(FORMAL_DIR); mkdir -p $(FORMAL_DIR); cd $(ROOT)/dv/formal; status=0; \
	printf '%-20s %-6s %-6s %-28s %s\n' proof mode depth result seconds; \
	for proof in $(FORMAL_PROOFS); do \
	  script=$${proof%%:*}.sby; task=; [ "$$proof" != "$${proof#*:}" ] && task=$${proof#*:}; \
	  name=$${proof/:/_}; prefix=$${task:+$$task: }; \
	  mode=$$(grep -E "^($$prefix)?mode " $$script | awk '{print $$NF}'); \
	  depth=$$(grep -E "^($$prefix)?depth " $$script | awk '{print $$NF}'); \
	  if grep -qE "^($$prefix)?abc pdr" $$script; then depth=none; fi; \
	  start=$$(date +%s); \
	  timeout $(FORMAL_TIMEOUT) sby -f $$script -d $(FORMAL_DIR)/$$name $$task > $(FORMAL_DIR)/$$name.log 2>&1; rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$rc -eq 124 ]; then result="fail timeout"; \
	  elif grep -q 'DONE (PASS' $(FORMAL_DIR)/$$name.log; then result=pass; \
	  elif grep -q 'DONE (FAIL' $(FORMAL_DIR)/$$name.log; then result="fail property refuted"; \
	  elif grep -q 'DONE (UNKNOWN' $(FORMAL_DIR)/$$name.log; then result="fail undecided"; \
	  else result="fail did not run"; fi; \
	  [ "$$result" = pass ] || status=1; \
	  printf '%-20s %-6s %-6s %-28s %s\n' $$name $$mode $${depth:--} "$$result" $$seconds; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# The simulator counts no coverage, so the top-level tests run again on
# plain Verilator builds of the three models, and every unit testbench is
# built with Verilator as a binary of its own. Each run leaves coverage.dat
# in its folder, and the report reads the merged database. The cover points
# of dv/cover are bound into the top-level models only. Generated code is
# compiled at -O1 and -O0, because at -O2 one top-level build ran past ten
# minutes.
COVER_DIR     := $(BUILD)/coverage
COVER_JOBS    ?= 3
COVER_TIMEOUT ?= 600
COVER_BUILD_TIMEOUT ?= 1800
COVER_TARGET  := 90
COVER_POINTS  := $(ROOT)/dv/cover/rbt_cover.sv
COVER_FLAGS   := --coverage-line --coverage-user
COVER_TOP     := $(foreach t,$(TOP_TESTS),$(COVER_DIR)/top/$(t).result)
COVER_UNIT    := $(foreach t,$(UNIT_TESTS),$(COVER_DIR)/unit/$(t).result)
COVER_RESULTS := $(COVER_UNIT) $(COVER_TOP)
COVER_ENV      = $(TEST_ENV) TEST_TIMEOUT=$(COVER_TIMEOUT) DV_SIM=verilator \
                 DV_BUILD=$(COVER_DIR)/model DV_JOBS=1 DV_CXXFLAGS=-std=c++17 \
                 DV_EXTRA_VFLAGS='$(COVER_FLAGS)' DV_EXTRA_SOURCES=$(COVER_POINTS)
COVER_UNIT_VFLAGS := --binary --timing --assert $(COVER_FLAGS) -j 1 -Wno-fatal -Wno-lint -Wno-style \
                     --x-assign unique --x-initial unique --output-split 3000 \
                     -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

.PHONY: coverage-clean coverage-results coverage-report

coverage:
	@$(MAKE) --no-print-directory coverage-clean
	@$(MAKE) --no-print-directory -k -j$(COVER_JOBS) coverage-results; status=$$?; \
	$(MAKE) --no-print-directory coverage-report && exit $$status

coverage-clean:
	@rm -rf $(COVER_DIR)

coverage-results: $(COVER_RESULTS)

# Fails on a build failure, a failed or timed-out run, a run without a
# coverage file, a folder or the total below target, or a missed cover point.
# A failed run of a test in the README known issues is listed and does not
# fail the target, as in the test summary, once it has left its coverage file.
coverage-report:
	@cd $(COVER_DIR) 2>/dev/null || { echo "coverage: no runs in $(COVER_DIR)"; exit 1; }; failed=0; \
	known=" $$($(PYTHON) $(ROOT)/dv/test_summary.py --known $(README) | tr '\n' ' ') "; \
	for result in $(COVER_RESULTS); do \
	  name=$${result#$(COVER_DIR)/}; name=$${name%.result}; \
	  words=$$(cat $$result 2>/dev/null || echo "fail no result"); \
	  if [ "$${words%% *}" = pass ]; then continue; fi; \
	  case "$$known" in \
	    *" $${name##*/} "*) [ -f $${result%.result}/coverage.dat ] || [ -f model/runs/*/$${name##*/}/coverage.dat ] \
	                          && { echo "$$name : $$words (known issue)"; continue; } ;; \
	  esac; \
	  echo "$$name : $$words"; failed=$$((failed + 1)); \
	done; \
	runs=$$(( $$(ls -d model/runs/*/* 2>/dev/null | wc -l) + $(words $(COVER_UNIT)) )); \
	data=$$(ls model/runs/*/*/coverage.dat $(addsuffix /coverage.dat,$(basename $(COVER_UNIT))) 2>/dev/null | wc -l); \
	echo "$$runs runs, $$data coverage files, $$failed runs failed" > runs.txt; \
	cat */seconds.txt 2>/dev/null | sort -rn | head -n 1 | awk '{print "longest run " $$2 ", " $$1 " s"}' >> runs.txt; \
	cat runs.txt; \
	[ $$data -gt 0 ] || exit 1; \
	verilator_coverage --write merged.dat model/runs/*/*/coverage.dat \
	  $$(ls $(addsuffix /coverage.dat,$(basename $(COVER_UNIT))) 2>/dev/null) > merge.log 2>&1 || { cat merge.log; exit 1; }; \
	verilator_coverage --write-info merged.info merged.dat >> merge.log 2>&1 || { cat merge.log; exit 1; }; \
	set -o pipefail; $(PYTHON) $(ROOT)/dv/coverage_report.py $(ROOT) merged.dat --target $(COVER_TARGET) \
	  --plan dv/README.rst --points $(COVER_POINTS) \
	  $(foreach b,$(BUILDS),--list rtl/rbt_$(b).f) | tee summary.txt; status=$$?; \
	[ $$failed -eq 0 ] && [ $$data -eq $$runs ] || { echo "coverage: a run failed or left no data"; status=1; }; \
	exit $$status

# The three models build under this make, so they share its job slots.
$(COVER_DIR)/model.stamp:
	@mkdir -p $(COVER_DIR)/top
	@$(COVER_ENV) $(MAKE) --no-print-directory -f $(ROOT)/dv/harness/harness.mk dv-build \
	  > $(COVER_DIR)/build.log 2>&1 || { tail -n 40 $(COVER_DIR)/build.log; exit 1; }
	@touch $@

$(COVER_DIR)/top/%.result: $(COVER_DIR)/model.stamp
	@start=$$(date +%s); $(COVER_ENV) $(ROOT)/dv/run_test.sh top $* $@ $(ROOT); \
	seconds=$$(($$(date +%s) - start)); echo "$$seconds $*" >> $(COVER_DIR)/top/seconds.txt; \
	echo "coverage ran $* in $$seconds s : $$(cat $@)"

# A unit testbench builds in its own folder and writes coverage.dat there.
# The units wait for the top-level models, because make takes its targets in
# list order and would otherwise hold the top-level runs back behind every
# unit build. The long unit builds then start before the short top-level runs.
$(COVER_DIR)/unit/%.result: | $(COVER_DIR)/model.stamp
	@mkdir -p $(COVER_DIR)/unit/$*; cd $(ROOT); start=$$(date +%s); \
	dir=dv/unit/$(*D); top=$(*F); list=$$dir/$$top.f; [ -f $$list ] || list=$$dir/tb.f; \
	log=$(COVER_DIR)/unit/$*.log; \
	if ! timeout -k 10 $(COVER_BUILD_TIMEOUT) verilator $(COVER_UNIT_VFLAGS) -f $$list --top-module $$top \
	    --Mdir $(COVER_DIR)/unit/$* > $$log 2>&1; then \
	  echo "build does not compile under Verilator" > $@; \
	else \
	  timeout -k 10 $(COVER_TIMEOUT) $(COVER_DIR)/unit/$*/V$$top +verilator+seed+$(TEST_SEED) \
	    +verilator+rand+reset+2 +verilator+coverage+file+$(COVER_DIR)/unit/$*/coverage.dat >> $$log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then echo "timeout after $(COVER_TIMEOUT) s" > $@; \
	  elif [ $$status -ne 0 ] || grep -q '^TEST FAILED' $$log; then echo "fail $$(grep -m 1 '^TEST FAILED' $$log)" > $@; \
	  elif grep -q '^TEST PASSED' $$log; then echo pass > $@; \
	  else echo "fail no TEST PASSED line" > $@; fi; \
	fi; \
	seconds=$$(($$(date +%s) - start)); echo "$$seconds unit/$*" >> $(COVER_DIR)/unit/seconds.txt; \
	echo "coverage ran unit/$* in $$seconds s : $$(cat $@)"

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Full size on ASAP7 RVT cells. Setup is timed at the slow corner during
# synthesis and hold at the fast corner afterwards, both with ideal clocks.
# Macro Liberty goes last, because the first file sets the time unit.
SYNTH_DIR     := $(BUILD)/synth
FLOW_HOME     ?= /opt/orfs/flow
ASAP7_DIR     := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB     := $(ASAP7_DIR)/lib/NLDM
ASAP7_CELLS   := AO_RVT_%_nldm_211120.lib.gz OA_RVT_%_nldm_211120.lib.gz \
                 INVBUF_RVT_%_nldm_220122.lib.gz SIMPLE_RVT_%_nldm_211120.lib.gz \
                 SEQ_RVT_%_nldm_220123.lib
ASAP7_MACROS  := $(sort $(shell grep -ho 'fake[a-z0-9]*_[0-9]*x[0-9]*' $(ROOT)/rtl/asap7/*.sv))
LIB_SLOW      := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(subst %,SS,$(ASAP7_CELLS)))
LIB_FAST      := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(subst %,FF,$(ASAP7_CELLS)))
LIB_MACROS    := $(foreach m,$(ASAP7_MACROS),$(ASAP7_LIB)/$(m).lib)
SYNTH_LEFS    := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                 $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                 $(foreach m,$(ASAP7_MACROS),$(ASAP7_DIR)/lef/$(m).lef)
DONT_USE      := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
STA           ?= sta
# Units kept whole in the netlist, for unit-by-unit layout and the unit report
SYNTH_UNITS   := rbt_ingress rbt_psfp rbt_frer rbt_buffer rbt_sched rbt_edit rbt_admit rbt_regs
# Raises the size of flip-flop arrays that synthesis accepts, for trials only.
SYNTH_MEMORY_LIMIT ?=

synth:
	@rm -rf $(SYNTH_DIR); mkdir -p $(SYNTH_DIR)
	set -o pipefail; $(SYNTH_RUN) -list $(ROOT)/rtl/rbt_asap7.f -sdc $(ROOT)/syn/rbt_top.sdc \
	  -out $(SYNTH_DIR) -threads $(SYNTH_THREADS) -libs "$(LIB_SLOW) $(LIB_MACROS)" \
	  -lefs "$(SYNTH_LEFS)" -dont_use "$(DONT_USE)" -units "$(SYNTH_UNITS)" \
	  $(if $(SYNTH_MEMORY_LIMIT),-memory_limit $(SYNTH_MEMORY_LIMIT)) 2>&1 | tee $(SYNTH_DIR)/synth.log
	HOLD_LIBS="$(LIB_FAST) $(LIB_MACROS)" NETLIST=$(SYNTH_DIR)/rbt_top.v SDC=$(ROOT)/syn/rbt_top.sdc \
	  OUT=$(SYNTH_DIR) $(STA) -no_init -no_splash -exit $(ROOT)/syn/sta_hold.tcl > $(SYNTH_DIR)/sta.log 2>&1
	@echo "---- synthesis at 480 MHz"; cat $(SYNTH_DIR)/summary.txt
	@echo "---- units"; cat $(SYNTH_DIR)/units.txt

# One unit alone, setup only, for quick trials: make synth-unit UNIT=rbt_frer
synth-unit:
	@test -n "$(UNIT)" || { echo "name the unit: make synth-unit UNIT=rbt_x"; exit 2; }
	@rm -rf $(SYNTH_DIR)-$(UNIT); mkdir -p $(SYNTH_DIR)-$(UNIT)
	set -o pipefail; $(SYNTH_RUN) -list $(ROOT)/rtl/rbt_asap7.f -sdc $(ROOT)/syn/rbt_unit.sdc \
	  -out $(SYNTH_DIR)-$(UNIT) -threads $(SYNTH_THREADS) -libs "$(LIB_SLOW) $(LIB_MACROS)" \
	  -lefs "$(SYNTH_LEFS)" -dont_use "$(DONT_USE)" -top $(UNIT) \
	  > $(SYNTH_DIR)-$(UNIT)/synth.log 2>&1
	@echo "---- $(UNIT) at 480 MHz"; cat $(SYNTH_DIR)-$(UNIT)/summary.txt; cat $(SYNTH_DIR)-$(UNIT)/units.txt

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The block is laid out unit by unit, each from its own synthesis with the
# unit constraints, through the stock OpenROAD flow and syn/config.mk.
# Layouts run one after another with NUM_CORES each. The two
# largest units are laid out module by module: every module that rbt_sched
# or rbt_buffer instantiates is laid out once for each set of parameters it
# is instantiated with. Both units hold only instances and wiring, so these
# layouts cover all of their logic. UNIT=rbt_sched or UNIT=rbt_buffer lays
# out the whole unit. The top level keeps its few gates in rbt_top_join.
PNR_DIR   := $(BUILD)/pnr
PNR_WHOLE := rbt_regs rbt_frer rbt_psfp rbt_edit rbt_admit rbt_ingress
PNR_SCHED := rbt_sched_time rbt_sched_regs rbt_sched_port rbt_sched_port_1g rbt_sched_sum
PNR_BUF   := rbt_buf_regs rbt_buf_admit rbt_buf_meta rbt_buf_cells rbt_buf_wr rbt_buf_enq \
             rbt_buf_arb rbt_buf_desc rbt_buf_queue rbt_buf_release rbt_buf_data \
             rbt_buf_rd_1g rbt_buf_rd_10g rbt_buf_prog rbt_buf_look
PNR_GLUE  := rbt_top_join
PNR_UNITS := $(PNR_WHOLE) $(PNR_SCHED) $(PNR_BUF) $(PNR_GLUE)
PNR_LIST   = $(or $(UNIT),$(PNR_UNITS))
NUM_CORES ?= $(shell nproc)

# Layouts named apart from their module, with the module parameters of the
# instances they stand for. Any other layout is its module at its defaults,
# which for rbt_sched_port are those of a 10 Gb/s port.
PNR_TOP_rbt_sched_port_1g    := rbt_sched_port
PNR_PARAMS_rbt_sched_port_1g := FAST=0
PNR_TOP_rbt_buf_meta         := rbt_ram_1r1w
PNR_PARAMS_rbt_buf_meta      := DEPTH=2048 WIDTH=40 STAGE=0
PNR_TOP_rbt_buf_desc         := rbt_ram_1r1w
PNR_PARAMS_rbt_buf_desc      := DEPTH=2048 WIDTH=111 STAGE=1
PNR_PARAMS_rbt_buf_arb       := N=16
PNR_TOP_rbt_buf_rd_1g        := rbt_buf_rd
PNR_PARAMS_rbt_buf_rd_1g     := FAST=0
PNR_TOP_rbt_buf_rd_10g       := rbt_buf_rd
PNR_PARAMS_rbt_buf_rd_10g    := FAST=1

PNR_TOP     = $(or $(PNR_TOP_$(PNR_UNIT)),$(PNR_UNIT))
PNR_PARAMS  = $(PNR_PARAMS_$(PNR_UNIT))
PNR_NETLIST = $(PNR_DIR)/$(PNR_UNIT)/synth/$(PNR_TOP).v
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
              FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NUM_CORES)

pnr:
	@status=0; \
	[ -n "$(UNIT)" ] || $(MAKE) --no-print-directory netlist-check || exit 1; \
	for unit in $(PNR_LIST); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	[ -n "$(UNIT)" ] || $(MAKE) --no-print-directory netlist-test || status=1; \
	exit $$status

# Figures of the layouts already run, without running them again
.PHONY: pnr-report
pnr-report:
	@status=0; \
	$(PYTHON) $(ROOT)/syn/pnr_report.py $(PNR_DIR) $(PNR_LIST) || status=1; \
	$(MAKE) --no-print-directory equiv-report || status=1; \
	exit $$status

# Synthesis keeps its inner stages for the equivalence check. The flow takes
# the netlist of this build folder by name, so that no other build is read.
# Each step writes its wall time to times.txt.
.PHONY: pnr-unit
pnr-unit:
	@test -n "$(PNR_UNIT)" || { echo "pnr-unit needs PNR_UNIT"; exit 2; }
	@rm -rf $(PNR_DIR)/$(PNR_UNIT); mkdir -p $(PNR_DIR)/$(PNR_UNIT)/synth
	@echo "---- $(PNR_UNIT): synthesis of $(PNR_TOP) $(PNR_PARAMS)"; start=$$(date +%s); \
	$(SYNTH_RUN) -list $(ROOT)/rtl/rbt_asap7.f -sdc $(ROOT)/syn/rbt_unit.sdc \
	  -out $(PNR_DIR)/$(PNR_UNIT)/synth -threads $(NUM_CORES) -libs "$(LIB_SLOW) $(LIB_MACROS)" \
	  -lefs "$(SYNTH_LEFS)" -dont_use "$(DONT_USE)" -top $(PNR_TOP) $(if $(PNR_PARAMS),-params "$(PNR_PARAMS)") \
	  -stages $(PNR_DIR)/$(PNR_UNIT)/synth/stages > $(PNR_DIR)/$(PNR_UNIT)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/$(PNR_UNIT)/synth/synth.log; exit 1; }; \
	test -f $(PNR_NETLIST) || { echo "no netlist $(PNR_NETLIST)"; exit 1; }; \
	echo "synthesis $$(( $$(date +%s) - start )) s" | tee $(PNR_DIR)/$(PNR_UNIT)/times.txt
	@echo "---- $(PNR_UNIT): layout"; start=$$(date +%s); \
	$(PNR_FLOW) RBT_UNIT=$(PNR_UNIT) RBT_TOP=$(PNR_TOP) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  WORK_HOME=$(PNR_DIR)/$(PNR_UNIT) > $(PNR_DIR)/$(PNR_UNIT)/flow.log 2>&1; rc=$$?; \
	echo "layout $$(( $$(date +%s) - start )) s, exit $$rc" | tee -a $(PNR_DIR)/$(PNR_UNIT)/times.txt; \
	[ $$rc -eq 0 ] || { tail -n 30 $(PNR_DIR)/$(PNR_UNIT)/flow.log; exit 1; }
	@$(MAKE) --no-print-directory equiv-unit PNR_UNIT=$(PNR_UNIT)

# ----------------------------------------------------------------------------
# Equivalence
# ----------------------------------------------------------------------------
# The routed netlist of each unit is proved equal to its RTL, with the
# macros compared at their pins. Only a proof passes.
EQUIV_LIBS = $(LIB_SLOW) $(LIB_MACROS)

equiv:
	@status=0; \
	for unit in $(PNR_LIST); do \
	  $(MAKE) --no-print-directory equiv-unit PNR_UNIT=$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory equiv-report || status=1; \
	exit $$status

.PHONY: equiv-unit equiv-report
equiv-unit:
	@test -n "$(PNR_UNIT)" || { echo "equiv-unit needs PNR_UNIT"; exit 2; }
	@dir=$(PNR_DIR)/$(PNR_UNIT); start=$$(date +%s); \
	$(EQUIV_RUN) $(addprefix -G ,$(PNR_PARAMS)) $(PNR_TOP) $(ROOT)/rtl/rbt_asap7.f \
	  $$dir/results/asap7/$(PNR_UNIT)/base/6_final.v $$dir/synth/stages $$dir/equiv \
	  $(EQUIV_LIBS) > $$dir/equiv.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ]; then result=proved; else result="not proved (exit $$rc)"; fi; \
	echo "$(PNR_UNIT) $$result, $$(( $$(date +%s) - start )) s" | tee $$dir/equiv.result; \
	[ $$rc -eq 0 ]

equiv-report:
	@echo "---- equivalence of the routed netlists"; status=0; \
	for unit in $(PNR_LIST); do \
	  if [ -f $(PNR_DIR)/$$unit/equiv.result ]; then cat $(PNR_DIR)/$$unit/equiv.result; \
	  else echo "$$unit not run"; status=1; fi; \
	  grep -q proved, $(PNR_DIR)/$$unit/equiv.result 2>/dev/null || status=1; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Netlist tests
# ----------------------------------------------------------------------------
# The full netlist of make synth runs with the kit's cell models and the
# macro models of dv/macros: one top-level test on the two-state model with
# the C++ testbench, then a four-state run from unknown state through reset
# and initialization. The top-level test sends frames through six ports.
# flood_multicast, through all eight, passes too but runs past the two
# minutes a test may take on the netlist. make pnr checks the netlist before
# its layouts and runs these tests after them, unless UNIT names one unit.
NETLIST_DIR     := $(BUILD)/netlist
NETLIST         ?= $(SYNTH_DIR)/rbt_top.v
NETLIST_TEST    ?= edit_rewrite
NETLIST_TIMEOUT ?= $(TEST_TIMEOUT)
NETLIST_CELLS   := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
NETLIST_INPUTS  := $(DV_RTL) $(ROOT)/syn/rbt_top.sdc $(SYNTH_SCRIPT)

.PHONY: netlist-check
netlist-check:
	@test -f $(NETLIST) || { echo "netlist test: no netlist $(NETLIST), run make synth first"; exit 1; }
	@newer=$$(find $(NETLIST_INPUTS) -newer $(NETLIST) 2>/dev/null | head -n 1); \
	[ -z "$$newer" ] || { echo "netlist test: $(NETLIST) is older than $$newer, run make synth again"; exit 1; }

netlist-test: netlist-check
	@status=0; \
	echo "---- netlist model"; \
	$(MAKE) --no-print-directory $(NETLIST_DIR)/model/Vrbt_top || status=1; \
	tail -n 1 $(NETLIST_DIR)/model/build.log; \
	echo "---- netlist $(NETLIST_TEST)"; \
	if [ $$status -eq 0 ]; then \
	  start=$$(date +%s); \
	  timeout -k 10 $(NETLIST_TIMEOUT) $(MAKE) --no-print-directory netlist-run \
	    > $(NETLIST_DIR)/$(NETLIST_TEST).log 2>&1; rc=$$?; \
	  tail -n 3 $(NETLIST_DIR)/$(NETLIST_TEST).log; \
	  [ $$rc -eq 124 ] && echo "TEST FAILED: timeout after $(NETLIST_TIMEOUT) s"; \
	  echo "$(NETLIST_TEST) $$(( $$(date +%s) - start )) s, exit $$rc"; \
	  { [ $$rc -eq 0 ] && tail -n 1 $(NETLIST_DIR)/$(NETLIST_TEST).log | grep -q '^TEST PASSED'; } || status=1; \
	else echo "TEST FAILED: no model"; fi; \
	echo "---- netlist from X"; \
	{ cat $(NETLIST_DIR)/netlist.f; echo $(ROOT)/dv/netlist/tb_netlist_x.sv; } > $(NETLIST_DIR)/from_x.f; \
	start=$$(date +%s); \
	timeout -k 10 $(NETLIST_TIMEOUT) $(SIM_NETLIST_CMD) -f $(NETLIST_DIR)/from_x.f --top tb_netlist_x \
	  > $(NETLIST_DIR)/from_x.log 2>&1; rc=$$?; \
	tail -n 4 $(NETLIST_DIR)/from_x.log; \
	[ $$rc -eq 124 ] && echo "TEST FAILED: timeout after $(NETLIST_TIMEOUT) s"; \
	echo "from X $$(( $$(date +%s) - start )) s, exit $$rc"; \
	{ [ $$rc -eq 0 ] && tail -n 1 $(NETLIST_DIR)/from_x.log | grep -q '^TEST PASSED'; } || status=1; \
	if [ $$status -eq 0 ]; then echo "netlist test passed"; else echo "netlist test failed"; fi; \
	exit $$status

# The build time and peak memory go to the end of build.log.
$(NETLIST_DIR)/model/Vrbt_top: $(NETLIST) $(DV_SOURCES) $(DV_HEADERS) $(ASAP7_MODELS)
	@rm -rf $(NETLIST_DIR)/model; mkdir -p $(NETLIST_DIR)/model
	@printf '%s\n' $(NETLIST_CELLS) $(ASAP7_MODELS) $(NETLIST) > $(NETLIST_DIR)/netlist.f
	@/usr/bin/time -f "build %e s, peak memory %M KiB" -a -o $(NETLIST_DIR)/model/build.log \
	  $(SIM_VERILATE) $(DV_VFLAGS) -f $(NETLIST_DIR)/netlist.f $(DV_SOURCES) --Mdir $(NETLIST_DIR)/model \
	  -CFLAGS "$(DV_CXXFLAGS) -I$(ROOT)/include -I$(DV_HARNESS_DIR) $(DV_DEFINES_full)" \
	  >> $(NETLIST_DIR)/model/build.log 2>&1 || { tail -n 30 $(NETLIST_DIR)/model/build.log; exit 1; }

.PHONY: netlist-run
netlist-run:
	@cd $(ROOT) && mkdir -p $(NETLIST_DIR)/run && \
	$(NETLIST_DIR)/model/Vrbt_top +test=$(NETLIST_TEST) +variant=full +out=$(NETLIST_DIR)/run \
	  +cases=$(DV_CASES) $(DV_RUN_FLAGS)

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
MUTANT_ENV := $(TEST_ENV) JOBS=$(JOBS)

mutants:
	@$(MUTANT_ENV) $(PYTHON) $(ROOT)/dv/mutants/mutate.py run

mutants-draw:
	@test -n "$(UNIT)" || { echo "name the unit: make mutants-draw UNIT=rbt_x"; exit 2; }
	@$(PYTHON) $(ROOT)/dv/mutants/mutate.py draw $(UNIT)

# ----------------------------------------------------------------------------
# Murphi models
# ----------------------------------------------------------------------------
MODEL_DIR     := $(BUILD)/model
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
MODELS        := $(wildcard $(ROOT)/dv/model/*.m)

model:
	@mkdir -p $(MODEL_DIR); status=0; \
	[ -n "$(MODELS)" ] || { echo "no Murphi models in dv/model"; exit 1; }; \
	for model in $(MODELS); do \
	  name=$$(basename $$model .m); \
	  rumur --threads $(MODEL_THREADS) --output $(MODEL_DIR)/$$name.c $$model && \
	  cc -std=c11 -O2 -mcx16 -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread && \
	  timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1; rc=$$?; \
	  tail -n 5 $(MODEL_DIR)/$$name.log; \
	  if [ $$rc -eq 0 ]; then echo "model $$name: passed"; \
	  else echo "model $$name: failed (exit $$rc)"; status=1; fi; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
