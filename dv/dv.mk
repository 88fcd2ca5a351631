TEST_VERILATE ?= verilator
COVERAGE_REPORT ?= verilator_coverage

DV_BUILD := $(BUILD)/dv
DV_MODEL_DIR ?= dv/model
DV_RTL ?= -f $(FILELIST) $(MACRO_MODELS)
DV_JOBS ?= $(shell nproc)
# Under a make that already shares job slots, the runs take their share of
# them instead of DV_JOBS more.
DV_RUN_JOBS = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(DV_JOBS))
DV_TIMEOUT ?= 900

# The harness is built with TEST_VERILATE, which runs the tests several times as
# fast. The mutant copies set DV_VERILATE to the simulator, because their builds
# must be quick and most of their runs end early.
DV_VERILATE ?= $(TEST_VERILATE)

# The tests run on a build that counts line and branch coverage and the cover
# properties of dv/cov, and each run leaves its data for make coverage and make
# fcov. The simulator of the mutant copies counts no coverage, so they get the
# plain build, as does DV_COVERAGE= on the command line.
DV_COVERAGE ?= $(if $(filter $(TEST_VERILATE),$(DV_VERILATE)),1)

# Tests in run order. Known issues still print FAIL but do not fail the target.
DV_TESTS := throughput me_throughput me_pan smoke alpha0_exact rates alpha64 vector interlaced_out \
  guards wide errors axi_errors refusals drop_mode drop_recover stall_mode commits reset link \
  capture_dram irq commit_drain enable_gap stats_regs reset_mid me_static me_edge me_random \
  me_axi_err me_reset post_fields pan_zoom upc_vectors upc_accuracy coloc
# Tests of four converters, which the harness links as stripes. They run on the same
# build as the others, and the list only names them.
DV_CHAIN_TESTS := link
# Each fragment adds its own known issues.
DV_KNOWN_ISSUES ?=
TEST ?=

# The longest runs get limits of their own. The cycle watchdog still applies.
dv-run-me_pan me_pan: DV_TIMEOUT := 2400
dv-run-me_throughput me_throughput dv-run-throughput throughput: DV_TIMEOUT := 1800

# FIGURES
# Runs that only measure a figure of the Results table go to make figures and
# are not run in CI. Their fragments add them here. me_throughput is the only
# test that checks ME_CYCLES against the ends of the passes, and it goes here
# as well because its 18 CPU minutes do not fit the CI budget of two cores.
DV_FIGURES := throughput me_throughput me_pan pan_zoom

# REGRESSION
# Tests that only make regress runs, outside CI, each with its reason in its
# fragment. make regress runs every test but the figure runs.
DV_REGRESS :=

# Each group of tests adds its names and known issues in a fragment of its own.
include $(sort $(wildcard dv/tests/*.mk))

-include $(DV_MODEL_DIR)/model.mk
include dv/unit/unit.mk

DV_SELECTED := $(if $(TEST),$(TEST),$(filter-out $(DV_FIGURES) $(DV_REGRESS),$(DV_TESTS)))

# RUN ORDER
# The longest runs start first, so that no long run is left alone at the end
# while the other cores wait. Ordered by their CPU time in the coverage build.
DV_LONGEST := seam nr_target film_hold upc_edge field_clips me_edge film_seq_end upc_inconsistent \
  film_stripes film_lock seq_change_pass stripe_cut_32 stripe_cut_22 static_1080i stall_mode \
  field_repeat nr_exact wide
DV_ORDERED = $(foreach test,$(DV_LONGEST),$(filter $(test),$(DV_SELECTED))) \
  $(filter-out $(DV_LONGEST),$(DV_SELECTED))
DV_SOURCES := $(wildcard dv/harness/*.cpp dv/harness/*.h dv/tests/*.cpp dv/tests/*.h \
  $(DV_MODEL_DIR)/*.cpp $(DV_MODEL_DIR)/*.h) $(wildcard dv/tb/*.sv dv/tb/*.svh)
DV_CPP := $(wildcard dv/harness/*.cpp dv/tests/*.cpp) \
  $(filter-out %selftest.cpp,$(wildcard $(DV_MODEL_DIR)/*.cpp))
DV_RTL_FILES := $(wildcard $(shell cat $(FILELIST) 2>/dev/null) $(MACRO_MODELS))

# Random start state comes from the harness, which seeds it with the test seed.
# The harness and the model take about 1% of a run, so -O1 is enough for them
# and compiles in four fifths of the time of -O2.
DV_CFLAGS := -O1 -std=c++17 -I$(abspath dv/harness) -I$(abspath dv/tests) -I$(abspath $(DV_MODEL_DIR))
DV_VFLAGS := --cc --exe --build --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
  -Idv/tb --build-jobs $(DV_JOBS) -CFLAGS "$(DV_CFLAGS)"

# COVERAGE BUILD FLAGS
# The constructors that register the coverage points are compiled without optimization,
# because at -O1 they took more than 15 minutes. The level of the harness itself goes to
# OPT_FAST, since the one in CFLAGS would come after OPT_SLOW.
DV_COV_VFLAGS := $(subst $(DV_CFLAGS),$(filter-out -O%,$(DV_CFLAGS)),\
  $(subst --build-jobs,--coverage-line --coverage-user --build-jobs,$(DV_VFLAGS))) \
  -MAKEFLAGS OPT_FAST=-Os -MAKEFLAGS OPT_SLOW=-O0
DV_COV_SV := $(wildcard dv/cov/*.sv)
DV_COV_DATA := $(DV_BUILD)/cov

DV_BUILD_VFLAGS := $(if $(DV_COVERAGE),$(DV_COV_VFLAGS),$(DV_VFLAGS))
DV_BUILD_SV := $(DV_RTL) $(if $(DV_COVERAGE),$(DV_COV_SV)) dv/tb/memc_tb_top.sv
DV_OBJ := $(DV_BUILD)/$(if $(DV_COVERAGE),obj_cov,obj)
DV_BIN := $(DV_OBJ)/Vmemc_tb_top
DV_COV_RUN_FLAGS = $(if $(DV_COVERAGE),+cov_file=$(DV_COV_DATA)/$(1).dat)

# A change of simulator, options or file list rebuilds the harness, one of the number of
# build jobs does not.
DV_FLAGS_FILE := $(DV_OBJ).flags
DV_FLAGS_TEXT := $(DV_VERILATE) $(subst --build-jobs $(DV_JOBS),,$(DV_BUILD_VFLAGS)) $(DV_BUILD_SV)
$(shell mkdir -p $(DV_BUILD); [ "$$(cat $(DV_FLAGS_FILE) 2>/dev/null)" = '$(DV_FLAGS_TEXT)' ] \
  || echo '$(DV_FLAGS_TEXT)' > $(DV_FLAGS_FILE))

.PHONY: dv-test dv-build dv-selfcheck dv-figures dv-regress coverage coverage-unit fcov

# Four converters of a chain test are four instances of this model in the harness.
$(DV_BIN): $(DV_SOURCES) $(DV_RTL_FILES) $(if $(DV_COVERAGE),$(DV_COV_SV)) $(DV_FLAGS_FILE)
	@mkdir -p $(DV_OBJ)
	$(DV_VERILATE) $(DV_BUILD_VFLAGS) $(DV_BUILD_SV) $(DV_CPP) \
	  --top-module memc_tb_top -Mdir $(DV_OBJ) > $(DV_OBJ).log 2>&1 \
	  || { tail -n 40 $(DV_OBJ).log; exit 1; }

dv-build: $(DV_BIN)

# dv_run NAME,BINARY,EXTRA
# Prints one PASS or FAIL line and leaves the verdict in NAME.status for dv-test.
# Textures and clips a test generates go to its own folder under work, which is
# deleted when the test passes, so that only the clips of failed runs are left.
define dv_run
	@mkdir -p $(DV_BUILD)/logs $(DV_COV_DATA)
	@log=$(DV_BUILD)/logs/$(1).log; \
	rm -f $(DV_COV_DATA)/$(1).dat; \
	if [ -x $(2) ] && timeout $(DV_TIMEOUT) $(2) +test=$(1) +workdir=$(DV_BUILD)/work/$(1) $(3) \
	    $(call DV_COV_RUN_FLAGS,$(1)) > $$log 2>&1 \
	    && grep -qx "RESULT: PASS $(1)" $$log; then \
	  grep "^METRIC:" $$log; echo "PASS: $(1)"; echo PASS > $(DV_BUILD)/logs/$(1).status; \
	  rm -rf $(DV_BUILD)/work/$(1); \
	elif echo " $(DV_KNOWN_ISSUES) " | grep -q " $(1) "; then \
	  grep "^METRIC:" $$log 2>/dev/null; echo "FAIL: $(1) (known issue, log $$log)"; \
	  echo KNOWN > $(DV_BUILD)/logs/$(1).status; \
	else \
	  grep "^METRIC:" $$log 2>/dev/null; echo "FAIL: $(1) (log $$log)"; \
	  echo FAIL > $(DV_BUILD)/logs/$(1).status; \
	fi
endef

dv-run-%:
	$(call dv_run,$*,$(DV_BIN),$(DV_RUN_FLAGS))

# A failed build still gives one FAIL line per test.
dv-test:
	@rm -f $(addprefix $(DV_BUILD)/logs/,$(addsuffix .status,$(DV_SELECTED)))
	@$(MAKE) --no-print-directory dv-build TEST="$(TEST)" || true
	@$(MAKE) --no-print-directory $(DV_RUN_JOBS) $(addprefix dv-run-,$(DV_ORDERED))
	@for test in $(DV_SELECTED); do \
	  grep -qx -e PASS -e KNOWN $(DV_BUILD)/logs/$$test.status 2>/dev/null || exit 1; \
	done

# The figure runs, for make figures. They count no coverage, and the plain build runs them in
# about two thirds of the CPU time.
dv-figures:
	+@$(MAKE) --no-print-directory dv-test TEST="$(DV_FIGURES)" DV_COVERAGE=

# The full runs, for make regress
dv-regress:
	+@$(MAKE) --no-print-directory dv-test TEST="$(filter-out $(DV_FIGURES),$(DV_TESTS))"

# Harness self-check: DRAM model against a scripted master, no design involved
dv-selfcheck: $(DV_BIN)
	$(call dv_run,harness_selfcheck,$(DV_BIN),)
	@grep -qx PASS $(DV_BUILD)/logs/harness_selfcheck.status

# COVERAGE
# Line and branch coverage per file and per unit of rtl/ and the macro models, from the data
# that make test left, so the tests that it ran are the ones counted. Run in the same make
# as test, the report waits for it. A test that failed, a known issue aside, or that left no
# data fails the target after the table is printed. The merged data goes to a folder of its
# own, so that the data of the runs is not counted twice.
DV_COV_TESTS = $(DV_SELECTED)
DV_COV_FILES = $(addprefix $(DV_COV_DATA)/,$(addsuffix .dat,$(DV_COV_TESTS)))
DV_COV_REPORT := $(DV_COV_DATA)/report
DV_COV_MIN ?= 90

coverage: $(filter test,$(MAKECMDGOALS))
	@status=0; \
	for test in $(DV_COV_TESTS); do \
	  grep -qx -e PASS -e KNOWN $(DV_BUILD)/logs/$$test.status 2>/dev/null \
	    || { echo "failed or missing run: $$test"; status=1; }; \
	  [ -s $(DV_COV_DATA)/$$test.dat ] || { echo "no coverage data from $$test"; status=1; }; \
	done; \
	data=$$(ls $(DV_COV_FILES) 2>/dev/null); \
	[ -n "$$data" ] || { echo "FAIL: coverage (no data, make test leaves it)"; exit 1; }; \
	mkdir -p $(DV_COV_REPORT); \
	$(COVERAGE_REPORT) --write $(DV_COV_REPORT)/merged.dat $$data > $(DV_COV_REPORT)/merge.log 2>&1 \
	  && $(COVERAGE_REPORT) --write-info $(DV_COV_REPORT)/coverage.info $(DV_COV_REPORT)/merged.dat \
	  && $(COVERAGE_REPORT) --annotate $(DV_COV_REPORT)/annotated --annotate-min 1 \
	    $(DV_COV_REPORT)/merged.dat > $(DV_COV_REPORT)/annotate.log 2>&1 \
	  || { tail -n 20 $(DV_COV_REPORT)/merge.log $(DV_COV_REPORT)/annotate.log; status=1; }; \
	python3 scripts/coverage_table.py --min $(DV_COV_MIN) --files $(FILELIST) $(MACRO_LIST) \
	  -- $(DV_COV_REPORT)/merged.dat > $(DV_COV_REPORT)/table.txt || status=1; \
	cat $(DV_COV_REPORT)/table.txt; \
	if [ $$status = 0 ]; then echo "PASS: coverage"; else echo "FAIL: coverage"; exit 1; fi

# UNIT TESTBENCHES
# The Verilator twins of make regress with coverage, in a build folder of their own, one data
# file per test and seed. They hold some units only, so their table has no minimum.
DV_UNIT_COV_DIR := $(BUILD)/unit-cov

coverage-unit:
	@rm -rf $(DV_UNIT_COV_DIR)/data
	@mkdir -p $(DV_UNIT_COV_DIR)/data
	+@status=0; \
	$(MAKE) --no-print-directory unit-regress UNIT_BUILD=$(DV_UNIT_COV_DIR) \
	  UNIT_VL_FLAGS='--coverage-line --coverage-user -MAKEFLAGS OPT_SLOW=-O0' \
	  UNIT_VL_RUN_FLAGS='+verilator+coverage+file+$(abspath $(DV_UNIT_COV_DIR))/data/$$(1).$$$$$$$$seed.dat' \
	  || status=1; \
	data=$$(ls $(DV_UNIT_COV_DIR)/data/*.dat 2>/dev/null); \
	[ -n "$$data" ] || { echo "FAIL: coverage-unit (no data)"; exit 1; }; \
	python3 scripts/coverage_table.py --partial --files $(FILELIST) $(MACRO_LIST) -- $$data \
	  || status=1; \
	if [ $$status = 0 ]; then echo "PASS: coverage-unit"; else echo "FAIL: coverage-unit"; exit 1; fi

# FUNCTIONAL COVERAGE
# The cover points of dv/cov against the data of the same runs. Every bin must be in the
# data, a bin never hit must have its reason in dv/cov/unhit.tsv, and a bin listed there must
# not be hit.
fcov: $(filter test,$(MAKECMDGOALS))
	@mkdir -p $(DV_COV_REPORT)
	@rm -f $(DV_COV_REPORT)/fcov.txt
	@missing=$$(for file in $(DV_COV_FILES); do [ -s $$file ] || echo $$file; done); \
	if [ -z "$$missing" ] && python3 scripts/fcov_report.py --bins dv/cov --unhit dv/cov/unhit.tsv \
	    $(DV_COV_FILES) > $(DV_COV_REPORT)/fcov.txt 2>&1; then \
	  cat $(DV_COV_REPORT)/fcov.txt; echo "PASS: fcov"; \
	else \
	  cat $(DV_COV_REPORT)/fcov.txt 2>/dev/null; [ -z "$$missing" ] || echo "no coverage data:" $$missing; \
	  echo "FAIL: fcov (table $(DV_COV_REPORT)/fcov.txt)"; exit 1; \
	fi

# ONE TEST
# build-T compiles, T runs and fails on a failed check. The mutant runner uses
# these on a copy of the RTL.
$(addprefix build-,$(DV_TESTS)): build-%:
	@$(MAKE) --no-print-directory dv-build TEST=$*

$(DV_TESTS): %: build-%
	$(call dv_run,$*,$(DV_BIN),$(DV_RUN_FLAGS))
	@grep -qx PASS $(DV_BUILD)/logs/$*.status
