include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_axi_wr
export DESIGN_NICKNAME = memc_axi_wr
export SDC_FILE = $(SYN_DIR)/units/memc_axi_wr.sdc
