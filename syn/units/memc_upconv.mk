include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_upconv
export DESIGN_NICKNAME = memc_upconv
export SDC_FILE = $(SYN_DIR)/units/memc_upconv.sdc

# The unit names its own sources so that it can be timed alone.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_ram_1r1w.sv \
  rtl/memc_tile_cache_reach.sv rtl/memc_tile_cache_tags.sv rtl/memc_tile_cache_issue.sv \
  rtl/memc_tile_cache_fill.sv rtl/memc_tile_cache_data.sv rtl/memc_tile_cache.sv \
  rtl/memc_upconv_blocks.sv rtl/memc_upconv_bilinear.sv rtl/memc_upconv_blend.sv \
  rtl/memc_out_raster.sv rtl/memc_eroded_read.sv rtl/memc_upconv_records.sv \
  rtl/memc_upconv_coloc.sv rtl/memc_upconv.sv)

# Four read clients as in memc_top, so the vector and co-located readers are
# synthesized with the rest.
export VERILOG_TOP_PARAMS = ReadClients 4

# Ports are timed against the tree after it is built (see the SDC), and the
# repair of the clock tree step waits for that.
export PORTS_FROM_TREE = 1
export SKIP_CTS_REPAIR_TIMING = 1

# MACRO FIELD
# Columns of macros are spaced 8 um apart, because every signal pin of a
# register file lies on one vertical edge and escapes through the gap beside
# its column. The placer stacks the macros of a column without gaps whatever
# the halo height. At 2 um it packed the 879 macros of the full-size unit into
# dense arrays at two edges, with its own estimate of overflowing wire at
# 3.7 m, and at 8 um it spreads the columns among the cells, at 1.5 to 2.1 m.
export MACRO_PLACE_HALO = 8 2
