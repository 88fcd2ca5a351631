# DESIGN FILES
unit_upconv_RTL := $(UNIT_COMMON_RTL) rtl/memc_eroded_read.sv rtl/memc_upconv_records.sv \
  rtl/memc_upconv_coloc.sv rtl/memc_upconv_blend.sv $(UNIT_MACRO_MODELS)
unit_upconv_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/upconv/tb_memc_upconv_readers.sv
unit_upconv_DUT := memc_upconv_coloc
unit_upconv_SUMMARY := pictures|co-located tiles|co-located pictures|field beats|error beats|cycles per block|blend

# TESTS
unit-upconv_SPEC := upconv tb_memc_upconv_readers 1 2 3 4
unit-upconv-long_SPEC := upconv tb_memc_upconv_readers 5
unit-upconv-long_ARGS := +long

UNIT_UPCONV_TESTS := unit-upconv unit-upconv-long
UNIT_UPCONV_ALL := $(UNIT_UPCONV_TESTS) $(addsuffix -vl,$(UNIT_UPCONV_TESTS))

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_UPCONV_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_upconv_readers,unit_upconv))

UNIT_SIM_TESTS += $(UNIT_UPCONV_TESTS)
UNIT_VL_TESTS += $(addsuffix -vl,$(UNIT_UPCONV_TESTS))
UNIT_TESTS += $(UNIT_UPCONV_ALL)

.PHONY: $(UNIT_UPCONV_ALL) $(addprefix build-,$(UNIT_UPCONV_ALL))

unit-build: $(addprefix build-,$(UNIT_UPCONV_ALL))
