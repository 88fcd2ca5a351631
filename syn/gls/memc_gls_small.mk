include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_gls_small
export DESIGN_NICKNAME = memc_gls_small
export VERILOG_FILES += $(SYN_DIR)/gls/memc_gls_small.sv
