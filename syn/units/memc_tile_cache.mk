include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_tile_cache
export DESIGN_NICKNAME = memc_tile_cache

# Sixteen of the 128 sets keep the unit near 40,000 cells. The set read
# multiplexers are then 16 to 1, so the full-size cache is timed within
# memc_upconv.
export VERILOG_TOP_PARAMS = Sets 16 Ways 8
