include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NAME = memc_axi_wr
export DESIGN_NICKNAME = memc_axi_wr
export SDC_FILE = $(SYN_DIR)/units/memc_axi_wr.sdc

# The unit is bounded by its 2,912 pins, which need a die perimeter of about
# 280 um, so its core is filled to a fifth only.
export CORE_UTILIZATION = 20
