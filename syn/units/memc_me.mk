include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_me
export DESIGN_NICKNAME = memc_me
export SDC_FILE = $(SYN_DIR)/units/memc_me.sdc
