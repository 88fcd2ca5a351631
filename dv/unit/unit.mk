# Unit testbenches of the buffer manager, the reference tile cache, the
# capture unit, the match engine, the estimation pass, the global motion
# fitter, the vector post-processor, the de-interlacer, the noise reducer and
# the cadence detector, run in the simulator and in Verilator. Included by
# dv/dv.mk.

ifndef SIM_SV
include tools/tools.mk
endif

UNIT_TOP_MAKEFILE := $(firstword $(MAKEFILE_LIST))
BUILD ?= build
UNIT_BUILD := $(BUILD)/unit
UNIT_VERILATOR ?= verilator
UNIT_VL_FLAGS ?=
UNIT_VL_RUN_FLAGS ?=
UNIT_JOBS ?= $(shell nproc)
UNIT_RUN_JOBS = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(UNIT_JOBS))
UNIT_TIMEOUT ?= 300
# Set by the mutant runner: a kill needs one failing seed, so the seeds after
# it are not run.
UNIT_STOP_AT_FAILURE ?=
# Stripe records trailing by several pictures are lost, a case the
# specification leaves open (Stripe link).
UNIT_KNOWN_ISSUES ?=

# DESIGN FILES
# Own lists, because these units build without the rest of the design.
UNIT_COMMON_RTL := rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_ram_sp.sv rtl/memc_ram_1r1w.sv
UNIT_MACRO_MODELS := $(shell cat rtl/memc_macros.f 2>/dev/null)

unit_fbm_RTL := $(UNIT_COMMON_RTL) rtl/memc_fbm.sv
unit_fbm_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/fbm/tb_memc_fbm.sv
unit_fbm_DUT := memc_fbm

unit_cache_RTL := $(UNIT_COMMON_RTL) $(sort $(wildcard rtl/memc_tile_cache*.sv)) $(UNIT_MACRO_MODELS)
unit_cache_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/cache/tb_memc_tile_cache.sv
unit_cache_DUT := memc_tile_cache

unit_capture_RTL := $(UNIT_COMMON_RTL) rtl/memc_in_protocol.sv rtl/memc_in_decimate.sv \
  rtl/memc_in_tiler.sv rtl/memc_in_stats.sv rtl/memc_stats_link.sv rtl/memc_in_writer.sv $(UNIT_MACRO_MODELS)
unit_capture_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/capture/tb_memc_in_writer.sv
unit_capture_DUT := memc_in_writer

unit_match_RTL := $(UNIT_COMMON_RTL) $(sort $(wildcard rtl/memc_match*.sv)) $(UNIT_MACRO_MODELS)
unit_match_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/match/tb_memc_match.sv
unit_match_DUT := memc_match

unit_gmf_RTL := $(UNIT_COMMON_RTL) $(sort $(wildcard rtl/memc_gmf*.sv)) $(UNIT_MACRO_MODELS)
unit_gmf_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/gmf/tb_memc_gmf.sv
unit_gmf_DUT := memc_gmf

# Summary METRIC lines, echoed to the console. The logs keep every line.
unit_fbm_SUMMARY := requests
unit_cache_SUMMARY := waits after warm-up|windows per cycle|co-located samples
unit_capture_SUMMARY := stalls inside pictures|beats per cycle
unit_match_SUMMARY := latency|bubbles|candidates per cycle|cycles per block
unit_gmf_SUMMARY := fits|cycles from the last sample

# TESTS
# name: unit, top module, seeds, plusargs
unit-fbm_SPEC := fbm tb_memc_fbm 1 2 3
unit-fbm-lenient_SPEC := fbm tb_memc_fbm_lenient 1 2 3
unit-cache_SPEC := cache tb_memc_tile_cache 1 2 3
unit-cache-small_SPEC := cache tb_memc_tile_cache_small 1 2
unit-cache-nostall_SPEC := cache tb_memc_tile_cache 1 2
unit-cache-nostall_ARGS := +mode=nostall
unit-capture_SPEC := capture tb_memc_in_writer 1 2 3 4 5 6
unit-capture-late-links_SPEC := capture tb_memc_in_writer 13 21
unit-capture-late-links_ARGS := +late_links +mode=frames
unit-match_SPEC := match tb_memc_match 1 2 3 4 5 6
unit-match-long_SPEC := match tb_memc_match 7
unit-match-long_ARGS := +long
unit-gmf_SPEC := gmf tb_memc_gmf 1 2 3 4

UNIT_SIM_TESTS := unit-fbm unit-fbm-lenient unit-cache unit-cache-small unit-cache-nostall \
  unit-capture unit-capture-late-links unit-match unit-match-long unit-gmf
UNIT_VL_TESTS := $(addsuffix -vl,$(UNIT_SIM_TESTS))
UNIT_TESTS := $(UNIT_SIM_TESTS) $(UNIT_VL_TESTS)

.PHONY: unit-test unit-build $(UNIT_TESTS) $(addprefix build-,$(UNIT_TESTS))

# DPI OBJECTS
# Shared by every test of a testbench and, through the compiler cache, by the
# mutant copies. A failed compile leaves no object, so the tests that need it
# print their own FAIL lines.
UNIT_DPI_OBJ := $(UNIT_BUILD)/dpi/obj
UNIT_DPI_HEADERS := $(wildcard dv/model/*.h dv/unit/*/*.h)

$(UNIT_DPI_OBJ)/%.o: %.cpp $(UNIT_DPI_HEADERS)
	@mkdir -p $(dir $@)
	@$(OBJCACHE) $(CXX) $(SIM_DPI_CXXFLAGS) -c -o $@ $< > $(@:.o=.log) 2>&1 \
	  || { tail -n 30 $(@:.o=.log); rm -f $@; }

# unit_check NAME,SEEDS,DIR,COMMAND,SUMMARY
# COMMAND runs in DIR and sees the seed as $$seed. A run passes when it exits
# 0 and its log holds the testbench's own RESULT: PASS line. Only METRIC lines
# matching SUMMARY are echoed.
define unit_check
	@mkdir -p $(UNIT_BUILD)/logs $(3)
	@failed=""; \
	for seed in $(2); do \
	  log=$(UNIT_BUILD)/logs/$(1).s$$seed.log; \
	  if ! (cd $(3) && timeout $(UNIT_TIMEOUT) $(4)) > $$log 2>&1 || ! grep -qx "RESULT: PASS" $$log; then \
	    failed="$$failed $$seed"; \
	  fi; \
	  grep -E "^METRIC: ($(5))" $$log | sed "s/^METRIC:/METRIC: $(1) seed $$seed/"; \
	  if [ -n "$$failed" ] && [ -n "$(UNIT_STOP_AT_FAILURE)" ]; then break; fi; \
	done; \
	if [ -z "$$failed" ]; then \
	  echo "PASS: $(1)"; \
	elif echo " $(UNIT_KNOWN_ISSUES) " | grep -q " $(1) "; then \
	  echo "FAIL: $(1) (known issue, seeds$$failed, logs $(UNIT_BUILD)/logs/$(1).s*.log)"; \
	else \
	  echo "FAIL: $(1) (seeds$$failed, logs $(UNIT_BUILD)/logs/$(1).s*.log)"; exit 1; \
	fi
endef

# unit_tests NAME
define unit_tests
$(1)_UNIT := unit_$$(word 1,$$($(1)_SPEC))
$(1)_TOP := $$(word 2,$$($(1)_SPEC))
$(1)_SEEDS := $$(wordlist 3,99,$$($(1)_SPEC))
$(1)_SOURCES = $$($$($(1)_UNIT)_RTL) $$($$($(1)_UNIT)_TB)
$(1)_SV = $$(filter-out %.cpp,$$($(1)_SOURCES))
$(1)_DPI = $$(filter %.cpp,$$($(1)_SOURCES))
$(1)_LIB = $$(if $$($(1)_DPI),$(UNIT_BUILD)/dpi/$(1).so)
$(1)_LOAD = $$(if $$($(1)_LIB),$$(call SIM_DPI_LOAD,$$(abspath $$($(1)_LIB))))
$(1)_BIN = $(UNIT_BUILD)/vl/$$($(1)_TOP)/V$$($(1)_TOP)

# The simulator compiles the SystemVerilog again on every run, which takes
# about a second. The DPI code is the slow part and comes built.
$(UNIT_BUILD)/dpi/$(1).so: $$(patsubst %.cpp,$(UNIT_DPI_OBJ)/%.o,$$($(1)_DPI))
	@rm -f $$@
	@if ls $$^ >/dev/null 2>&1; then $$(CXX) $$(SIM_DPI_LDFLAGS) -o $$@ $$^ || rm -f $$@; fi

# This build is a compile check, for the mutant runner.
build-$(1): $$($(1)_LIB)
	@mkdir -p $(UNIT_BUILD)/sim
	@if [ -z "$$(SIM_COMPILE_ONLY)" ]; then \
	  echo "tools/tools.mk defines no SIM_COMPILE_ONLY"; echo "FAIL: build-$(1)"; exit 1; \
	fi
	@if [ -n "$$($(1)_LIB)" ] && [ ! -f "$$($(1)_LIB)" ]; then \
	  echo "no DPI library $$($(1)_LIB)"; echo "FAIL: build-$(1)"; exit 1; \
	fi
	@if $$(SIM_SV) $$(SIM_THREADS) $$(SIM_COMPILE_ONLY) $$($(1)_SV) $$($(1)_LOAD) $$(SIM_TOP) $$($(1)_TOP) \
	    > $(UNIT_BUILD)/sim/build-$(1).log 2>&1; then \
	  echo "PASS: build-$(1)"; \
	else \
	  tail -n 20 $(UNIT_BUILD)/sim/build-$(1).log; echo "FAIL: build-$(1)"; exit 1; \
	fi

$(1): $$($(1)_LIB)
	$$(call unit_check,$(1),$$($(1)_SEEDS),$(UNIT_BUILD)/sim,$$(SIM_SV) $$(SIM_THREADS) \
	  $$(abspath $$($(1)_SV)) $$($(1)_LOAD) $$(SIM_TOP) $$($(1)_TOP) $$(SIM_SEED) $$$$seed $$(call SIM_RANDOM_STATE,$$$$seed,$$($$($(1)_UNIT)_DUT)) \
	  +seed=$$$$seed $$($(1)_ARGS),$$($$($(1)_UNIT)_SUMMARY))

build-$(1)-vl: $$($(1)_BIN)
	@if [ -x $$($(1)_BIN) ]; then echo "PASS: build-$(1)-vl"; else echo "FAIL: build-$(1)-vl"; exit 1; fi

$(1)-vl: $$($(1)_BIN)
	$$(call unit_check,$(1)-vl,$$($(1)_SEEDS),$$(dir $$($(1)_BIN)),./$$(notdir $$($(1)_BIN)) \
	  +seed=$$$$seed +verilator+seed+$$$$seed +verilator+rand+reset+2 $$($(1)_ARGS) $(UNIT_VL_RUN_FLAGS),$$($$($(1)_UNIT)_SUMMARY))
endef

$(foreach test,$(UNIT_SIM_TESTS),$(eval $(call unit_tests,$(test))))

# VERILATOR BUILDS
# One binary per top module. Unknown bits start random and are redrawn per
# run from the seed. A failed build leaves no binary and returns success, so
# every test of that binary still prints its own FAIL line.
# The generated C++ is compiled at -O1, which builds and runs these testbenches
# in less time than Verilator's own -Os.
UNIT_VL_BUILD_FLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --build-jobs $(UNIT_JOBS) -MAKEFLAGS OPT_FAST=-O1

# unit_binary TOP,UNIT
define unit_binary
$(UNIT_BUILD)/vl/$(1)/V$(1): $$($(2)_RTL) $$($(2)_TB)
	@mkdir -p $$(dir $$@)
	@$(UNIT_VERILATOR) $(UNIT_VL_BUILD_FLAGS) $(UNIT_VL_FLAGS) $$($(2)_RTL) $$($(2)_TB) \
	  --top-module $(1) -Mdir $$(dir $$@) > $$(dir $$@)build.log 2>&1 \
	  || { tail -n 30 $$(dir $$@)build.log; rm -f $$@; }
endef

$(eval $(call unit_binary,tb_memc_fbm,unit_fbm))
$(eval $(call unit_binary,tb_memc_fbm_lenient,unit_fbm))
$(eval $(call unit_binary,tb_memc_tile_cache,unit_cache))
$(eval $(call unit_binary,tb_memc_tile_cache_small,unit_cache))
$(eval $(call unit_binary,tb_memc_in_writer,unit_capture))
$(eval $(call unit_binary,tb_memc_match,unit_match))
$(eval $(call unit_binary,tb_memc_gmf,unit_gmf))

# SUITE
# Runs that only measure a figure are listed in UNIT_FIGURES by their
# fragments and run in make figures, outside CI.
UNIT_FIGURES :=

# Runs that make regress adds, outside CI. The Verilator twins repeat the
# simulator's runs of the same seeds and cost a Verilator build per testbench,
# so they run there.
UNIT_REGRESS = $(filter %-vl,$(UNIT_TESTS))

.PHONY: unit-figures unit-regress

unit-build: $(addprefix build-,$(UNIT_TESTS))

unit-test:
	@if $(MAKE) -f $(UNIT_TOP_MAKEFILE) --no-print-directory -k $(UNIT_RUN_JOBS) \
	    $(filter-out $(UNIT_FIGURES) $(UNIT_REGRESS),$(UNIT_TESTS)); then \
	  echo "PASS: unit-test"; \
	else \
	  echo "FAIL: unit-test"; exit 1; \
	fi

unit-figures:
	@if $(MAKE) -f $(UNIT_TOP_MAKEFILE) --no-print-directory -k $(UNIT_RUN_JOBS) \
	    $(filter $(UNIT_FIGURES),$(UNIT_TESTS)); then \
	  echo "PASS: unit-figures"; \
	else \
	  echo "FAIL: unit-figures"; exit 1; \
	fi

unit-regress:
	@if $(MAKE) -f $(UNIT_TOP_MAKEFILE) --no-print-directory -k $(UNIT_RUN_JOBS) \
	    $(filter-out $(UNIT_FIGURES),$(filter $(UNIT_REGRESS),$(UNIT_TESTS))); then \
	  echo "PASS: unit-regress"; \
	else \
	  echo "FAIL: unit-regress"; exit 1; \
	fi

# Fragments of units whose testbenches keep their own file lists
# Each unit with a testbench of its own adds its tests in a fragment.
include $(sort $(wildcard dv/unit/*/*.mk))
