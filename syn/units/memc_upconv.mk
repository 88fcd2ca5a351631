include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_upconv
export DESIGN_NICKNAME = memc_upconv

