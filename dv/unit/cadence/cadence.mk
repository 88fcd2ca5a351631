# DESIGN FILES
unit_cadence_RTL := $(UNIT_COMMON_RTL) rtl/memc_cadence.sv
unit_cadence_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/cadence/tb_memc_cadence.sv
unit_cadence_DUT := memc_cadence
unit_cadence_SUMMARY := decisions|locks|cuts|lag|pulse delay|false repeats|disabled

# TESTS
unit-cadence_SPEC := cadence tb_memc_cadence 1 2 3 4 5 6
unit-cadence-long_SPEC := cadence tb_memc_cadence 7 8
unit-cadence-long_ARGS := +long
# Locked to 2:2 on 24-in-60 frames with FILM_32 clear, with every repeat
# checked against the scene.
unit-cadence-wrong-cadence_SPEC := cadence tb_memc_cadence 1 2
unit-cadence-wrong-cadence_ARGS := +strict_truth
# Resets inside a film shot whose records go on with their predecessors
unit-cadence-reset_SPEC := cadence tb_memc_cadence 1 2 3
unit-cadence-reset_ARGS := +reset_kept

UNIT_CADENCE_TESTS := unit-cadence unit-cadence-long unit-cadence-wrong-cadence unit-cadence-reset
UNIT_CADENCE_ALL := $(UNIT_CADENCE_TESTS) $(addsuffix -vl,$(UNIT_CADENCE_TESTS))

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_CADENCE_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_cadence,unit_cadence))

# The Verilator build of this testbench takes about 15 minutes on one core,
# so make test runs the simulator only and the -vl twins run by name.
UNIT_SIM_TESTS += $(UNIT_CADENCE_TESTS)
UNIT_TESTS += $(UNIT_CADENCE_TESTS)

.PHONY: $(UNIT_CADENCE_ALL) $(addprefix build-,$(UNIT_CADENCE_ALL))

unit-build: $(addprefix build-,$(UNIT_CADENCE_TESTS))
