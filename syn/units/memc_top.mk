include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_top
export DESIGN_NICKNAME = memc_top
export SDC_FILE = $(SYN_DIR)/units/memc_top.sdc

# The whole design is placed flat. Its ports are timed against the tree once
# it is built, as in memc_upconv, whose own tree is 635 to 957 ps deep.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1

# Global placement is made for wire length alone, and timing is repaired
# from the resizer step on. Timing-driven placement reached an overflow of 0.30
# in 6.5 minutes, with its repair passes still to come, where placement for
# wire length reached 0.17 in the same time. Both were at 7.4 GB there.
export GPL_TIMING_DRIVEN = 0
