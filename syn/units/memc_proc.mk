include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_proc
export DESIGN_NICKNAME = memc_proc
export SDC_FILE = $(SYN_DIR)/units/memc_proc.sdc

# The unit names its own sources, so it is timed without the rest of the design.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_ram_1r1w.sv \
  rtl/memc_tile_cache_reach.sv rtl/memc_tile_cache_tags.sv rtl/memc_tile_cache_issue.sv \
  rtl/memc_tile_cache_fill.sv rtl/memc_tile_cache_data.sv rtl/memc_tile_cache.sv \
  rtl/memc_deint_recip.sv rtl/memc_deint.sv rtl/memc_nr.sv \
  rtl/memc_proc_bilinear.sv rtl/memc_eroded_read.sv rtl/memc_proc_blocks.sv \
  rtl/memc_proc_gather.sv rtl/memc_proc_writer.sv rtl/memc_proc.sv)

# Full size, with 128 sets in each of the three caches. The timing rows at 16
# sets were made with VERILOG_TOP_PARAMS="Sets 16" on the make command line.

# Ports are timed against the tree after it is built (see the SDC), and the
# repair of the clock tree step waits for that.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1

# MACRO FIELD
# With the halo of 2 um and 40 % utilization, global routing found 2,193 nets
# to cross a channel of 1,792 tracks between four data macros of the second
# cache. Each macro is kept 4 um clear on every side, so channels between
# macros are twice as wide, and the core is filled to 30 % to make room for
# the wider field.
export MACRO_PLACE_HALO = 4 4
export CORE_UTILIZATION = 30
