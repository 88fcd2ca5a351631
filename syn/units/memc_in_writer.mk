include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_in_writer
export DESIGN_NICKNAME = memc_in_writer
export SDC_FILE = $(SYN_DIR)/units/memc_in_writer.sdc
