include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_axi_rd
export DESIGN_NICKNAME = memc_axi_rd
