include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export SDC_FILE = $(SYN_DIR)/units/memc_top.sdc

# The whole design is placed flat. Its ports are timed against the tree once
# it is built, as in memc_upconv, whose own tree is 635 to 957 ps deep.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1

# Global placement is made for wire length alone, and timing is repaired
# from the resizer step on. Timing-driven placement was stopped at 7.8 GB, a
# third of the way through, and the routing estimate of the routability mode
# took the wire-length placement from 4.6 GB to 7.5 GB, both beside another
# layout on a machine that had run short of memory.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
