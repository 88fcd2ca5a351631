include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_cadence
export DESIGN_NICKNAME = memc_cadence
export SDC_FILE = $(SYN_DIR)/units/memc_cadence.sdc

# The unit names its own sources so that it can be timed alone.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,rtl/memc_pkg.sv rtl/memc_cadence.sv)
