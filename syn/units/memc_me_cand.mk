include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_me_cand
export DESIGN_NICKNAME = memc_me_cand
export SDC_FILE = $(SYN_DIR)/units/memc_me_cand.sdc

# The unit names its own sources so that it can be timed alone.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/rtl/,memc_pkg.sv memc_fifo.sv memc_ram_1r1w.sv \
  memc_me_cand_param.sv memc_me_cand_select.sv memc_me_cand.sv)
