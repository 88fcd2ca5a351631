include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_me
export DESIGN_NICKNAME = memc_me
