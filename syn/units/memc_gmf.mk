include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_gmf
export DESIGN_NICKNAME = memc_gmf
export SDC_FILE = $(SYN_DIR)/units/memc_gmf.sdc

# The unit names its own sources so that it can be timed alone.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,rtl/memc_pkg.sv rtl/memc_ram_1r1w.sv rtl/memc_gmf_div.sv rtl/memc_gmf_resid.sv rtl/memc_gmf.sv)
