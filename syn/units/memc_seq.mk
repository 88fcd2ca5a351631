include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_seq
export DESIGN_NICKNAME = memc_seq
export SDC_FILE = $(SYN_DIR)/units/memc_seq.sdc

# The launching flops sit up to about 260 ps down the unit's own tree at WC,
# which the 40 ps of the port clock charged against the share of every output.
# Ports are timed against the tree after it is built, as in memc_me.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1
