include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_tile_cache
export DESIGN_NICKNAME = memc_tile_cache
export SDC_FILE = $(SYN_DIR)/units/memc_tile_cache.sdc

# Full size, 128 sets of eight ways. The timing rows at 16 sets were made with
# VERILOG_TOP_PARAMS="Sets 16 Ways 8" on the make command line.

# The tree is about 520 ps deep at WC, and against the 40 ps of the port clock
# every input missed hold by up to 462 ps at BC, more than the repair could pad
# in the packed rows. Ports are timed against the tree after it is built, as
# in memc_me.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1
