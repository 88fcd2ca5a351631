include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_in_writer
export DESIGN_NICKNAME = memc_in_writer
export SDC_FILE = $(SYN_DIR)/units/memc_in_writer.sdc

# The statistics and protocol logic around (200, 160) left 862 router
# violations at a placement density of 0.60, so the cells are spread further.
export PLACE_DENSITY = 0.50

# The launching flops sit up to about 400 ps down the unit's own tree at WC,
# which the 40 ps of the port clock charged against the share of every output.
# Ports are timed against the tree after it is built, as in memc_me.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1
