include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_vec_mem
export DESIGN_NICKNAME = memc_vec_mem
export SDC_FILE = $(SYN_DIR)/units/memc_vec_mem.sdc

# The unit names its own sources so that it can be timed alone.
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_ram_sp.sv rtl/memc_ram_1r1w.sv rtl/memc_vec_mem_fetch.sv rtl/memc_vec_mem_write.sv rtl/memc_vec_mem.sv)
