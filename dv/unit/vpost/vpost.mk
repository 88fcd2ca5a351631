# DESIGN FILES
# The DPI sources go with the testbench, because the simulator and Verilator
# both compile C++ given on their command lines. The post-processing kernels
# need the estimation file for the model's field accessors and pack_vec_buffer.
unit_vpost_DPI := dv/unit/vpost/tb_memc_vpost_dpi.cpp dv/model/memc_model_post.cpp \
  dv/model/memc_model_me.cpp
unit_vpost_RTL := $(UNIT_COMMON_RTL) $(sort $(wildcard rtl/memc_vpost*.sv)) $(UNIT_MACRO_MODELS)
unit_vpost_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/vpost/tb_memc_vpost.sv $(unit_vpost_DPI)
unit_vpost_DUT := memc_vpost
unit_vpost_SUMMARY := pass cycles|cycles per record|passes|records covered|error beats

# TESTS
unit-vpost_SPEC := vpost tb_memc_vpost 1 2 3 4
unit-vpost-long_SPEC := vpost tb_memc_vpost 5
unit-vpost-long_ARGS := +long

UNIT_VPOST_TESTS := unit-vpost unit-vpost-long
UNIT_VPOST_ALL := $(UNIT_VPOST_TESTS) $(addsuffix -vl,$(UNIT_VPOST_TESTS))

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_VPOST_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_vpost,unit_vpost))
$(UNIT_BUILD)/vl/tb_memc_vpost/Vtb_memc_vpost: dv/model/memc_model.h

UNIT_SIM_TESTS += $(UNIT_VPOST_TESTS)
UNIT_VL_TESTS += $(addsuffix -vl,$(UNIT_VPOST_TESTS))
UNIT_TESTS += $(UNIT_VPOST_ALL)

.PHONY: $(UNIT_VPOST_ALL) $(addprefix build-,$(UNIT_VPOST_ALL))

unit-build: $(addprefix build-,$(UNIT_VPOST_ALL))
