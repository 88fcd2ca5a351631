include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_in_writer
export DESIGN_NICKNAME = memc_in_writer
