include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_nr
export DESIGN_NICKNAME = memc_nr
export SDC_FILE = $(SYN_DIR)/units/memc_nr.sdc

# The unit names its own sources so that it can be timed alone.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_ram_1r1w.sv \
  rtl/memc_nr.sv)
