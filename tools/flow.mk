# ============================================================================
# flow.mk : commands of the simulator, synthesis and layout tools
# ============================================================================
# The project Makefile and the top-level testbench rules read only the
# variables below, so a change of tools is a change of this file alone.

ifndef RBT_FLOW_MK
RBT_FLOW_MK := 1

RBT_TOOLS_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))

# ----------------------------------------------------------------------------
# Simulator
# ----------------------------------------------------------------------------
# One testbench, compiled and run at once with assertions on. The runner
# replaces @LIST@, @TOP@ and @SEED@.
SIM_UNIT_CMD  ?= poppy sim -f @LIST@ --top @TOP@ --seed @SEED@
# Parse and elaborate only, to tell a build error from a failing test.
SIM_BUILD_CMD ?= poppy sim --lint-only -f @LIST@ --top @TOP@
# Front end for C++ testbenches. It takes Verilator's options.
SIM_VERILATE  ?= poppy verilate
# A gate netlist in four states, without timing, from unknown start values.
SIM_NETLIST_CMD ?= poppy sim -nospecify

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
# Refuses latches, combinational loops, undriven and multiply driven nets.
ELAB_CMD      ?= gatesyn lint --rules chip --no-latches
# Marks a source as trusted, such as a macro model.
ELAB_TRUSTED  ?= --ours

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
SYNTH_TOOL    ?= gatesyn
SYNTH_SCRIPT  ?= $(RBT_TOOLS_DIR)/synth.tcl
SYNTH_THREADS ?= $(shell nproc)
# Takes -list, -sdc, -out, -threads, -libs, -lefs and -dont_use.
SYNTH_RUN     ?= TMPDIR=/tmp $(SYNTH_TOOL) $(SYNTH_SCRIPT)

# ----------------------------------------------------------------------------
# Layout and equivalence
# ----------------------------------------------------------------------------
PNR_EXE       ?= /usr/local/bin/laypnr
EQUIV_CMD     ?= eqcheck --config
# Writes the reference and the job of one unit and runs the check. Takes
# UNIT LIST NETLIST STAGES OUT LIB...
EQUIV_RUN     ?= $(RBT_TOOLS_DIR)/equiv.sh

endif
