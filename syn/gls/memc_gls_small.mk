include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_gls_small
export DESIGN_NICKNAME = memc_gls_small
export SDC_FILE = $(SYN_DIR)/units/memc_top.sdc
export VERILOG_FILES += $(SYN_DIR)/gls/memc_gls_small.sv
