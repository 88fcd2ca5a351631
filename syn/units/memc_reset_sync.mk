include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_reset_sync
export DESIGN_NICKNAME = memc_reset_sync
export SDC_FILE = $(SYN_DIR)/units/memc_reset_sync.sdc

export VERILOG_FILES = $(REPO_DIR)/rtl/memc_reset_sync.sv

# One copy per sign-off unit, as memc_top builds it
export VERILOG_TOP_PARAMS = Stages 2 Copies 13
