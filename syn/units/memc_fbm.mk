include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_fbm
export DESIGN_NICKNAME = memc_fbm
export SDC_FILE = $(SYN_DIR)/units/memc_fbm.sdc
