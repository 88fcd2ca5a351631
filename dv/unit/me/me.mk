# DESIGN FILES
# The DPI sources go with the testbench, because the simulator and Verilator
# both compile C++ given on their command lines.
unit_me_DPI := dv/unit/me/tb_memc_me_dpi.cpp dv/model/memc_model_me.cpp
unit_me_RTL := $(UNIT_COMMON_RTL) \
  $(sort $(wildcard rtl/memc_me*.sv rtl/memc_match*.sv rtl/memc_vec_mem*.sv)) $(UNIT_MACRO_MODELS)
unit_me_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/me/tb_memc_me.sv $(unit_me_DPI)
unit_me_DUT := memc_me
unit_me_SUMMARY := cycles per block|passes|parametric results|error beats

# TESTS
unit-me_SPEC := me tb_memc_me 1 2 3 4
unit-me-long_SPEC := me tb_memc_me 5
unit-me-long_ARGS := +long

UNIT_ME_TESTS := unit-me unit-me-long
UNIT_ME_ALL := $(UNIT_ME_TESTS) $(addsuffix -vl,$(UNIT_ME_TESTS))

# The Verilator twin of the long run repeats its checks and figure, so it runs
# in make figures and not in CI.
UNIT_FIGURES += unit-me-long-vl

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_ME_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_me,unit_me))
$(UNIT_BUILD)/vl/tb_memc_me/Vtb_memc_me: dv/model/memc_model.h

UNIT_SIM_TESTS += $(UNIT_ME_TESTS)
UNIT_VL_TESTS += $(addsuffix -vl,$(UNIT_ME_TESTS))
UNIT_TESTS += $(UNIT_ME_ALL)

.PHONY: $(UNIT_ME_ALL) $(addprefix build-,$(UNIT_ME_ALL))

unit-build: $(addprefix build-,$(UNIT_ME_ALL))

# CONVERGENCE FIGURES
# The model's search on plane waves at 200 velocities and six sizes, for the notes in
# doc/estimator.rst. The model's fields equal the design's in every estimation test. Not in
# CI nor in make figures, about 26 minutes of CPU time.
ME_SEARCH_BUILD := $(UNIT_BUILD)/me_search
ME_SEARCH_MODEL := $(filter-out %selftest.cpp,$(wildcard dv/model/*.cpp))
ME_SEARCH_OBJS := $(patsubst dv/model/%.cpp,$(ME_SEARCH_BUILD)/%.o,$(ME_SEARCH_MODEL)) \
  $(ME_SEARCH_BUILD)/me_search.o

$(ME_SEARCH_BUILD)/%.o: dv/model/%.cpp dv/model/memc_model.h
	@mkdir -p $(ME_SEARCH_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -c $< -o $@

$(ME_SEARCH_BUILD)/me_search.o: dv/unit/me/me_search.cpp dv/model/memc_model.h
	@mkdir -p $(ME_SEARCH_BUILD)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/model -c $< -o $@

$(ME_SEARCH_BUILD)/me_search: $(ME_SEARCH_OBJS)
	$(CXX) $^ -o $@

# A build error or a model exception fails the target.
.PHONY: me-search
me-search:
	@mkdir -p $(ME_SEARCH_BUILD)
	@if ! $(MAKE) --no-print-directory $(ME_SEARCH_BUILD)/me_search >$(ME_SEARCH_BUILD)/build.log 2>&1; then \
	  tail -n 30 $(ME_SEARCH_BUILD)/build.log; echo "FAIL: me-search (build, log $(ME_SEARCH_BUILD)/build.log)"; exit 1; \
	fi
	@if $(ME_SEARCH_BUILD)/me_search >$(ME_SEARCH_BUILD)/me_search.log 2>&1; then \
	  cat $(ME_SEARCH_BUILD)/me_search.log; \
	else \
	  tail -n 30 $(ME_SEARCH_BUILD)/me_search.log; echo "FAIL: me-search (log $(ME_SEARCH_BUILD)/me_search.log)"; exit 1; \
	fi
