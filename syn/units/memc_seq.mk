include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_seq
export DESIGN_NICKNAME = memc_seq
export SDC_FILE = $(SYN_DIR)/units/memc_seq.sdc
