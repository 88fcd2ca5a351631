# DESIGN FILES
UNIT_PROC_RTL := $(UNIT_COMMON_RTL) $(sort $(wildcard rtl/memc_deint*.sv rtl/memc_nr*.sv))
UNIT_PROC_TB := dv/unit/proc/tb_memc_proc.sv dv/unit/proc/tb_memc_proc_dpi.cpp

unit_deint_RTL := $(UNIT_PROC_RTL)
unit_deint_TB := $(UNIT_PROC_TB)
unit_deint_DUT := memc_deint
unit_deint_SUMMARY := beats|latency|table indices|gains

unit_nr_RTL := $(UNIT_PROC_RTL)
unit_nr_TB := $(UNIT_PROC_TB)
unit_nr_DUT := memc_nr
unit_nr_SUMMARY := beats|latency|gains

# TESTS
unit-deint_SPEC := deint tb_memc_deint 1 2 3 4
unit-nr_SPEC := nr tb_memc_nr 1 2 3 4

UNIT_PROC_TESTS := unit-deint unit-nr
UNIT_PROC_ALL := $(UNIT_PROC_TESTS) $(addsuffix -vl,$(UNIT_PROC_TESTS))

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_PROC_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_deint,unit_deint))
$(eval $(call unit_binary,tb_memc_nr,unit_nr))

UNIT_SIM_TESTS += $(UNIT_PROC_TESTS)
UNIT_VL_TESTS += $(addsuffix -vl,$(UNIT_PROC_TESTS))
UNIT_TESTS += $(UNIT_PROC_ALL)

.PHONY: $(UNIT_PROC_ALL) $(addprefix build-,$(UNIT_PROC_ALL))

unit-build: $(addprefix build-,$(UNIT_PROC_ALL))
