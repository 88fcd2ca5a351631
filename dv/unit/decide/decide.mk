# DESIGN FILES
unit_decide_RTL := $(UNIT_COMMON_RTL) rtl/memc_seq_decide.sv
unit_decide_TB := dv/unit/decide/tb_memc_seq_decide.sv
unit_decide_DUT := memc_seq_decide
unit_decide_SUMMARY := items|decisions

# TESTS
unit-decide_SPEC := decide tb_memc_seq_decide 1 2 3 4

UNIT_DECIDE_TESTS := unit-decide
UNIT_DECIDE_ALL := $(UNIT_DECIDE_TESTS) $(addsuffix -vl,$(UNIT_DECIDE_TESTS))

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_DECIDE_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_seq_decide,unit_decide))

UNIT_SIM_TESTS += $(UNIT_DECIDE_TESTS)
UNIT_TESTS += $(UNIT_DECIDE_ALL)

.PHONY: $(UNIT_DECIDE_ALL) $(addprefix build-,$(UNIT_DECIDE_ALL))

unit-build: $(addprefix build-,$(UNIT_DECIDE_ALL))
