# Layout, equivalence and gate-level simulation of one unit

# Floorplan to GDS under OpenROAD-flow-scripts with laypnr
PNR := $(TOOLS_DIR)/pnr

# Equivalence of a routed netlist with the RTL
EQUIV := $(TOOLS_DIR)/equiv

# Unit testbench on a routed netlist from unknown values
GLS := $(TOOLS_DIR)/gls

# Top-level harness test on a converter netlist from unknown values
GLS_TOP := $(TOOLS_DIR)/gls-top

# Synthesis of the converter for that test, with the probed modules kept whole
GLS_SYNTH := $(TOOLS_DIR)/gls-synth
