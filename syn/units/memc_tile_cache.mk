include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_tile_cache
export DESIGN_NICKNAME = memc_tile_cache
export SDC_FILE = $(SYN_DIR)/units/memc_tile_cache.sdc

# Full size, 128 sets of eight ways. The timing rows at 16 sets were made with
# VERILOG_TOP_PARAMS="Sets 16 Ways 8" on the make command line.
