include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_regs
export DESIGN_NICKNAME = memc_regs
export SDC_FILE = $(SYN_DIR)/units/memc_regs.sdc
