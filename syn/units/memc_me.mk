include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_me
export DESIGN_NICKNAME = memc_me
export SDC_FILE = $(SYN_DIR)/units/memc_me.sdc

# Ports are timed against the tree after it is built (see the SDC), and the
# repair of the clock tree step waits for that.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1

# The write data of the search window's macros lost up to 42 ps of hold
# between the repair after global routing and the routed layout, where the
# macro columns are congested. The repair here keeps 50 ps to cover that.
export HOLD_SLACK_MARGIN = 50
