include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_axi_rd
export DESIGN_NICKNAME = memc_axi_rd
export SDC_FILE = $(SYN_DIR)/units/memc_axi_rd.sdc
