# Commands of the team's synthesis, layout, simulation and equivalence tools.
# The Makefile and dv/dv.mk use these variables and never the program names.

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Programs that must be on PATH
TOOL_PROGRAMS := gatesyn poppy laypnr eqcheck

# Simulation
SIM_SV := poppy sim
SIM_SEED := --seed
SIM_TOP := --top
SIM_COMPILE_ONLY := --lint-only
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)
SIM_VERILATE := poppy verilate
# Start of the line the simulator prints for $error and a failed assertion
SIM_ERROR_PREFIX := ERROR:

# Top-level harness of make test and make regress, see README.rst
TEST_VERILATE := verilator

# One thread a run, because make already runs one job per core
SIM_THREADS := --threads 1 --build-threads 1

# DPI code of a testbench, built once and loaded by every seed. The simulator
# would otherwise compile it again for each run. Same compiler flags as its own
# build, against the standard svdpi.h that Verilator ships.
SIM_DPI_CXXFLAGS = -O1 -fPIC -I$(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
SIM_DPI_LDFLAGS := -shared
SIM_DPI_LOAD = -sv_lib $(basename $(1))

# Elaboration check: latches, loops, undriven and multiply driven nets are refused
ELAB := gatesyn lint --rules chip --no-latches --blackbox CLOCK_GATE_MODULE
ELAB_MACRO = $(foreach model,$(1),--ours $(model) --blackbox $(basename $(notdir $(model))))
ELAB_SCRIPT := $(TOOLS_DIR)/elab

# Synthesis and layout
SYNTH := $(TOOLS_DIR)/synth
TIMING := $(TOOLS_DIR)/timing
SYNTH_PROGRAM := gatesyn
PNR_EXE := $(shell command -v laypnr 2>/dev/null)
EQCHECK := eqcheck

# Version flags
TOOL_VERSION_gatesyn := gatesyn --version
TOOL_VERSION_poppy := poppy --version
TOOL_VERSION_laypnr := laypnr --version
TOOL_VERSION_eqcheck := eqcheck --version
include $(TOOLS_DIR)/layout.mk
