include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_vpost
export DESIGN_NICKNAME = memc_vpost
export SDC_FILE = $(SYN_DIR)/units/memc_vpost.sdc

# The unit names its own sources so that it can be timed alone.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_ram_1r1w.sv rtl/memc_vpost_fetch.sv rtl/memc_vpost_erode.sv rtl/memc_vpost_write.sv rtl/memc_vpost.sv)

# The tree is about 400 ps deep at WC, and against the 40 ps of the port clock
# that depth took most of the share that every output to memc_axi_wr keeps.
# Ports are timed against the tree after it is built, as in memc_me.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1
