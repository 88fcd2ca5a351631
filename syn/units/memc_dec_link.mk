include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_dec_link
export DESIGN_NICKNAME = memc_dec_link

# The endpoint is listed in rtl/memc.f but not instantiated by memc_top yet,
# so the unit names its own sources.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_dec_link.sv)
