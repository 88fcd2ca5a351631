# Every check prints "PASS: name" or "FAIL: name" and every target ends with
# one such line for itself. .ci/run counts these lines.

TOP ?= memc_top
FILELIST ?= rtl/memc.f
MACRO_LIST ?= rtl/memc_macros.f
BUILD := build
INFRA := $(BUILD)/infra
MUTANT_TABLE ?= dv/mutants.tsv

include tools/tools.mk

MACRO_MODELS := $(shell cat $(MACRO_LIST))
OPEN_PROGRAMS := verilator slang python3 make g++ sby

.DEFAULT_GOAL := lint
.PHONY: lint lint-files lint-verilator lint-slang test elab elab-selftest elab-design
.PHONY: dv-suite figures regress mutants mutants-listed mutant-proofs formal synth synth-unit timing-unit pnr pnr-unit layout-report equiv-unit gls-cache gls-synth gls-top gls-flops tools-check clean

# check NAME,LOG,COMMAND
define check
	@mkdir -p $(dir $(2))
	@if $(3) >$(2) 2>&1; then \
	  echo "PASS: $(1)"; \
	else \
	  tail -n 30 $(2); echo "FAIL: $(1) (log $(2))"; exit 1; \
	fi
endef

# group NAME,TARGETS
# The + marks the line as a recursive make, so the steps share the job slots
# and each one prints its lines as it ends.
define group
	+@if $(MAKE) --no-print-directory -k $(2); then \
	  echo "PASS: $(1)"; \
	else \
	  echo "FAIL: $(1)"; exit 1; \
	fi
endef

# LINT
lint:
	$(call group,lint,lint-files lint-verilator lint-slang)

lint-files:
	@missing=$$(for file in $$(cat $(FILELIST) $(MACRO_LIST)); do [ -f $$file ] || echo $$file; done); \
	if [ -z "$$missing" ]; then \
	  echo "PASS: lint-files"; \
	else \
	  echo "missing:" $$missing; echo "FAIL: lint-files"; exit 1; \
	fi

lint-verilator:
	$(call check,lint-verilator,$(INFRA)/lint/verilator.log,\
	  verilator --lint-only -Wall --top-module $(TOP) lint/verilator.vlt -f $(FILELIST) $(MACRO_MODELS))

# slang prints its warnings with exit status 0, so any warning fails here.
lint-slang:
	$(call check,lint-slang,$(INFRA)/lint/slang.log,\
	  slang --top $(TOP) -Werror -f $(FILELIST) $(MACRO_MODELS))

# TEST
-include dv/dv.mk

# Top-level harness and tests, unit testbenches and model self-test, side by
# side under one job limit.
test:
	@if [ ! -f dv/dv.mk ]; then echo "dv/dv.mk is missing"; echo "FAIL: test"; exit 1; fi
	$(call group,test,dv-suite unit-test model-selftest textures-check clips-check)

# The self-checks of the clip scripts, which make the same clip twice and
# compare, among other checks
.PHONY: clips-check
clips-check:
	$(call check,pulldown_check,$(INFRA)/clips/pulldown_check.log,python3 dv/scripts/pulldown.py --self-check)
	$(call check,clips_check,$(INFRA)/clips/clips_check.log,python3 dv/scripts/clips.py --self-check)

# The harness check and the top-level tests share the harness build, so the
# harnesses are built first and the two steps run after them, one after the
# other. A failed build is tried again by each step, which reports it.
dv-suite:
	+-@$(MAKE) --no-print-directory $(DV_BIN) >/dev/null 2>&1
	+-@$(MAKE) --no-print-directory dv-build >/dev/null 2>&1
	+@status=0; \
	$(MAKE) --no-print-directory dv-selfcheck || status=1; \
	$(MAKE) --no-print-directory dv-test || status=1; \
	exit $$status

# FIGURES
# Not in CI. The runs that only measure a figure of the Results table, about an
# hour of CPU time. Every check in them still fails the target.
figures:
	$(call group,figures,dv-figures unit-figures)

# REGRESSION
# Not in CI. Every top-level test but the figure runs, those that CI leaves
# out for their run time among them, and the Verilator twins of the unit tests.
regress:
	$(call group,regress,dv-regress unit-regress mutants-listed)

# ELABORATION
elab:
	$(call group,elab,elab-selftest elab-design)

elab-selftest:
	@$(ELAB_SCRIPT) --selftest $(INFRA)/elab/selftest

elab-design:
	@$(ELAB_SCRIPT) $(TOP) $(FILELIST) $(INFRA)/elab/$(TOP).log $(MACRO_MODELS)

# MUTANTS
# Each mutant is a job of its own, so the mutants share the job slots with the
# other targets, or run MUTANT_JOBS at a time alone. The copies go to
# $(BUILD)/mutants. Their top-level harness is built by the simulator, whose
# build of a changed design takes seconds where Verilator takes minutes.
MUTANT_JOBS ?= $(shell nproc)
MUTANT_ROWS ?=
MUTANT_RUN := scripts/mutants/run --build $(BUILD) --verilate '$(SIM_VERILATE)' --error-prefix '$(SIM_ERROR_PREFIX)' \
  --rows '$(MUTANT_ROWS)' $(MUTANT_TABLE)
MUTANT_LIST := scripts/mutants/run --rows '$(MUTANT_ROWS)' $(MUTANT_TABLE) --list
MUTANT_PROVE := scripts/mutants/prove --build $(BUILD) $(MUTANT_TABLE)

# make mutants prints one line for every row of the table and the counts. The
# rows not listed in dv/mutants_survivors.tsv and those listed as known run
# their tests. A row listed as equivalent takes the verdict of its proof from
# mutant-proofs-run, which make formal shares, so that one make runs each proof
# once. A waived row prints its reason, and a third waiver fails the target.
.PHONY: mutant-tests mutant-harness mutant-proofs-run mutant-proofs-formal mutant-proofs-verdict
mutants: mutant-tests mutant-proofs-run
	@if $(MUTANT_RUN) --report; then echo "PASS: mutants"; else echo "FAIL: mutants"; exit 1; fi

mutant-tests:
	@rm -f $(BUILD)/mutants/*/result
	+-@$(MAKE) --no-print-directory -k $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(MUTANT_JOBS)) \
	  $(addprefix mutant-,$(shell $(MUTANT_LIST)))

# make regress runs the tests of the rows listed as equivalent or waived, and
# fails when one of them is killed.
mutants-listed:
	@rm -f $(BUILD)/mutants/*/result
	+-@$(MAKE) --no-print-directory -k $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j$(MUTANT_JOBS)) \
	  $(addprefix mutant-,$(shell $(MUTANT_LIST) --listed only))
	@if $(MUTANT_RUN) --listed only --report; then echo "PASS: mutants-listed"; \
	else echo "FAIL: mutants-listed"; exit 1; fi

mutant-%:
	@$(MUTANT_RUN) --one $*

# The copies of the top-level rows wait for the harness of an unchanged copy,
# which fills the compiler cache, so that no two of them compile the whole
# harness side by side.
ifneq ($(filter mutant%,$(MAKECMDGOALS)),)
$(addprefix mutant-,$(shell $(MUTANT_LIST) --top-level) $(shell $(MUTANT_LIST) --top-level --listed only)): mutant-harness
endif

mutant-harness:
	@$(MUTANT_RUN) --harness

# The proofs of the rows listed as equivalent, about 11 CPU minutes, run once
# a make. The run keeps one result per row and always ends without error, so
# that neither make formal nor make mutants is held back, and both print the
# verdicts. make mutant-proofs and make mutant-proofs-formal run it alone.
mutant-proofs-run:
	@mkdir -p $(BUILD)/mutants
	@$(MUTANT_PROVE) >$(BUILD)/mutants/prove.log 2>&1 || true

mutant-proofs-verdict:
	@if $(MUTANT_PROVE) --report; then echo "PASS: mutant-proofs-formal"; \
	else echo "FAIL: mutant-proofs-formal"; exit 1; fi

mutant-proofs mutant-proofs-formal: mutant-proofs-run
	@$(MAKE) --no-print-directory mutant-proofs-verdict

# FORMAL
# In CI. The buffer manager's ownership proof, unbounded, at reduced size. The
# bus rules of the read master and the sequence rules of the decision link,
# bounded from reset (12 and 20 cycles) and unbounded by k-induction (about 40
# CPU seconds together), and the proofs of the mutants listed as equivalent.
.PHONY: formal-fbm formal-axi-rd-bmc formal-declink-bmc formal-unbounded
formal: mutant-proofs-run
	$(call group,formal,formal-fbm formal-axi-rd-bmc formal-declink-bmc formal-unbounded formal-declink-sim formal-declink-stripe-sim mutant-proofs-verdict)

formal-fbm:
	$(call check,formal-fbm,$(BUILD)/formal/fbm.log,\
	  sby -f --prefix $(BUILD)/formal/fbm formal/fbm/memc_fbm.sby)

formal-axi-rd-bmc:
	$(call check,formal-axi-rd-bmc,$(BUILD)/formal/axi_rd_bmc.log,\
	  sby -f --prefix $(BUILD)/formal/axi_rd formal/axi/memc_axi_rd.sby bmc)

# The decision link's bounded checks: the stripe mode rules of one endpoint,
# and the leaving of stripe mode with a follower of another leader and with
# an endpoint wired to its own input. The leave tasks pass only with a PASS
# status of each task and every cover reached inside the bmc depth.
DECLINK_LEAVE := formal/declink/memc_dec_link_leave.sby
.PHONY: formal-declink-stripe-bmc formal-declink-leave-other formal-declink-leave-self formal-declink-faults
formal-declink-bmc:
	$(call group,formal-declink-bmc,formal-declink-stripe-bmc formal-declink-leave-other formal-declink-leave-self)

formal-declink-stripe-bmc:
	$(call check,formal-declink-stripe-bmc,$(BUILD)/formal/declink_bmc.log,\
	  sby -f --prefix $(BUILD)/formal/declink formal/declink/memc_dec_link.sby bmc)

formal-declink-leave-other formal-declink-leave-self: formal-declink-leave-%:
	$(call check,formal-declink-leave-$*,$(BUILD)/formal/declink_leave_$*.log,\
	  { sby -f --prefix $(BUILD)/formal/declink_leave $(DECLINK_LEAVE) bmc_$* cover_$* && \
	  python3 formal/declink/leave_verdict.py $(DECLINK_LEAVE) $(BUILD)/formal/declink_leave bmc_$* cover_$*; })

# seed_sims NAME,SOURCES,TOP,EXTRA
# One run of the simulator for each seed of DECLINK_SIM_SEEDS, with random
# start state in the module EXTRA names. A seed fails on an error, an exit
# status other than 0 or a missing "RESULT: PASS" line.
define seed_sims
	@mkdir -p $(BUILD)/formal/$(1)
	@failed=""; \
	for seed in $(DECLINK_SIM_SEEDS); do \
	  log=$(BUILD)/formal/$(1)/s$$seed.log; \
	  if ! timeout 300 $(SIM_SV) $(SIM_THREADS) $(2) $(SIM_TOP) $(3) $(SIM_SEED) $$seed \
	      $(if $(4),$(call SIM_RANDOM_STATE,$$seed,$(4))) +seed=$$seed +cycles=100000 >$$log 2>&1 \
	      || ! grep -qx "RESULT: PASS" $$log; then \
	    failed="$$failed $$seed"; \
	  fi; \
	  grep "^METRIC:" $$log | sed "s/^METRIC:/METRIC: $(1) seed $$seed/"; \
	done; \
	if [ -z "$$failed" ]; then \
	  echo "PASS: $(1)"; \
	else \
	  echo "FAIL: $(1) (seeds$$failed, logs $(BUILD)/formal/$(1))"; exit 1; \
	fi
endef

# The checks of the leave harness also run in the simulator, on both wirings
# with random stimulus for a number of seeds.
DECLINK_SIM_SV := rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_dec_link.sv formal/declink/memc_dec_link_leave_check.sv \
  formal/declink/memc_dec_link_leave.sv formal/declink/tb_memc_dec_link_leave.sv
DECLINK_SIM_SEEDS := 1 2 3 4 5 6 7 8
.PHONY: formal-declink-sim
formal-declink-sim:
	$(call seed_sims,formal-declink-sim,$(DECLINK_SIM_SV),tb_memc_dec_link_leave,)

# The checks of the stripe harness and their invariants run in the simulator
# as well, on a standalone endpoint and on a leading and a following one in
# stripe mode, with random stimulus. A run in which a check is never tested
# fails.
DECLINK_STRIPE_SIM_SV := rtl/memc_pkg.sv rtl/memc_fifo.sv rtl/memc_dec_link.sv formal/declink/memc_dec_link_check.sv \
  formal/declink/memc_dec_link_formal.sv formal/declink/tb_memc_dec_link_formal.sv
.PHONY: formal-declink-stripe-sim
formal-declink-stripe-sim:
	$(call seed_sims,formal-declink-stripe-sim,$(DECLINK_STRIPE_SIM_SV),tb_memc_dec_link_formal,memc_dec_link_formal)

# Not in CI. Each deliberate test bug of formal/declink/faults.tsv is planted
# in a copy of the endpoint, and its property alone must fail. The random
# bench must catch the rows of DECLINK_SIM_FAULTS as well, each at its own
# check in one seed or more. Row f12 is left out, because in simulation its
# bad record fails the queue order checks and never the payload check.
DECLINK_SIM_FAULTS := f01,f02,f03,f04,f05,f06,f07,f08,f09,f10,f11,f13,f14,f15,f16,f18,f19,f20,f21,f22,f23,\
  r01,r02,r03,r04,r05,r06,r07,r08,r09,r10,r11,r12,r13,r14,r15,r16
.PHONY: formal-declink-sim-faults
formal-declink-faults:
	$(call check,formal-declink-faults,$(BUILD)/formal/declink_faults.log,\
	  python3 formal/declink/plant_faults.py --build $(BUILD)/formal/declink_faults)

formal-declink-sim-faults:
	$(call check,formal-declink-sim-faults,$(BUILD)/formal/declink_sim_faults.log,\
	  python3 formal/declink/plant_faults.py --build $(BUILD)/formal/declink_sim_faults --rows "$(DECLINK_SIM_FAULTS)" \
	  --seeds "$(DECLINK_SIM_SEEDS)" --sim "timeout 300 $(SIM_SV) $(SIM_THREADS) \
	  $(subst rtl/memc_dec_link.sv,{rtl},$(DECLINK_SIM_SV)) $(SIM_TOP) tb_memc_dec_link_leave \
	  $(SIM_SEED) {seed} +seed={seed} +cycles=100000")

formal-unbounded:
	$(call check,formal-axi-rd,$(BUILD)/formal/axi_rd_prove.log,\
	  sby -f --prefix $(BUILD)/formal/axi_rd formal/axi/memc_axi_rd.sby prove)
	$(call check,formal-declink,$(BUILD)/formal/declink_prove.log,\
	  sby -f --prefix $(BUILD)/formal/declink formal/declink/memc_dec_link.sby prove)
	$(call check,formal-declink-leave,$(BUILD)/formal/declink_leave_prove.log,\
	  { sby -f --prefix $(BUILD)/formal/declink_leave $(DECLINK_LEAVE) prove_other prove_self && \
	  python3 formal/declink/leave_verdict.py $(DECLINK_LEAVE) $(BUILD)/formal/declink_leave prove_other prove_self; })

# SYNTHESIS AND LAYOUT
# Not run in CI. Each needs FLOW_HOME. synth takes the whole converter at full
# size with the settings of syn/units/memc_top.mk. pnr lays it out unit by
# unit (SIGN-OFF LAYOUT, below).
TOP_CONFIG := syn/units/memc_top.mk
synth:
	@if $(SYNTH) $(TOP_CONFIG) $(BUILD)/syn/memc_top && $(TIMING) memc_top $(BUILD)/syn/memc_top; then \
	  echo "PASS: synth"; else echo "FAIL: synth"; exit 1; fi

# One unit with its settings in syn/units, for example UNIT=memc_fbm. A reduced
# size is given as UNIT_PARAMS="Sets 16", with a folder name of its own in
# UNIT_RUN.
export UNIT_PARAMS
UNIT_RUN ?= $(UNIT)
synth-unit:
	@if $(SYNTH) syn/units/$(UNIT).mk $(BUILD)/syn/$(UNIT_RUN); then echo "PASS: synth-$(UNIT_RUN)"; else echo "FAIL: synth-$(UNIT_RUN)"; exit 1; fi

timing-unit: synth-unit
	@if $(TIMING) $(UNIT) $(BUILD)/syn/$(UNIT_RUN); then echo "PASS: timing-$(UNIT_RUN)"; else echo "FAIL: timing-$(UNIT_RUN)"; exit 1; fi

# Floorplan to GDS of one unit at both corners, for example UNIT=memc_regs.
# Every layout is checked against the clock of the requirements, 320 MHz, at
# the slow and the fast corner.
export PNR_CLOCK_PERIOD := 3125
export PNR_CORNERS := WC BC
pnr-unit: synth-unit
	@if $(PNR) syn/units/$(UNIT).mk $(BUILD)/pnr/$(UNIT_RUN) \
	    $(BUILD)/syn/$(UNIT_RUN)/results/asap7/$(UNIT)/base/1_2_yosys.v; then \
	  echo "PASS: pnr-$(UNIT_RUN)"; else echo "FAIL: pnr-$(UNIT_RUN)"; exit 1; fi

# Routed netlist of one unit against its RTL, after make pnr-unit. The check
# of a unit named in EQUIV_X_UNITS lets every x value of its RTL take any
# value, as synthesis does. Every unit passes without it.
EQUIV_X_UNITS ?=
equiv-unit:
	@if EQUIV_GOLDEN_X=$(if $(filter $(UNIT_RUN),$(EQUIV_X_UNITS)),dont_care,free) \
	    $(EQUIV) syn/units/$(UNIT).mk $(BUILD)/syn/$(UNIT_RUN) $(BUILD)/pnr/$(UNIT_RUN) $(BUILD)/equiv/$(UNIT_RUN); then \
	  echo "PASS: equiv-$(UNIT_RUN)"; else echo "FAIL: equiv-$(UNIT_RUN)"; exit 1; fi

# SIGN-OFF LAYOUT
# The sign-off units are the instances directly under memc_top, the reset
# synchronizer among them. The up-converter and the processing pass are laid
# out with 8 sets in each cache, and the tile cache alone at full size. Each
# run is synthesized, laid out and checked for equivalence in folders of its
# own, as the unit targets above do. Runs go longest first, PNR_JOBS at a time
# with NUM_CORES each (2 unless given), and a failed run does not stop the
# others.
PNR_UNITS ?= memc_upconv_sets8 memc_tile_cache memc_proc_sets8 memc_in_writer memc_me memc_seq \
  memc_vpost memc_gmf memc_cadence memc_axi_wr memc_axi_rd memc_regs memc_fbm memc_dec_link memc_reset_sync
PNR_JOBS ?= 4
PNR_CORES := $(or $(NUM_CORES),2)
PNR_LOGS := $(BUILD)/signoff

# A run named <unit>_sets8 is <unit> with these top parameters, and such a run
# without them fails. They replace those of the unit's settings, so the
# up-converter names its read clients again.
PNR_PARAMS_memc_proc_sets8 := Sets 8
PNR_PARAMS_memc_upconv_sets8 := Sets 8 ReadClients 4
pnr_unit = $(patsubst %_sets8,%,$(1))

pnr:
	@rm -rf $(PNR_LOGS) && mkdir -p $(PNR_LOGS)
	@echo "Layout of $(words $(PNR_UNITS)) runs, $(PNR_JOBS) at a time with $(PNR_CORES) cores each"
	+@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-run-,$(PNR_UNITS)) || true
	@status=0; \
	for run in $(PNR_UNITS); do \
	  result=$$(cat $(PNR_LOGS)/$$run.result 2>/dev/null || echo "not run"); \
	  printf '  %-24s %s\n' $$run "$$result"; \
	  [ "$$result" = "synth PASS, pnr PASS, equiv PASS" ] || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: pnr"; else echo "FAIL: pnr"; exit 1; fi

# Three steps of one run. The layout takes the netlist of the first step
# (make's -o), and a step after a failed one is not run and fails.
pnr-run-%:
	@result=; failed=; \
	if [ "$(call pnr_unit,$*)" != "$*" ] && [ -z "$(PNR_PARAMS_$*)" ]; then \
	  echo "FAIL: synth-$* (no top parameters for this size)"; result="synth FAIL"; failed=synth; \
	fi; \
	for step in synth pnr equiv; do \
	  case "$$result" in *"$$step "*) continue;; esac; \
	  log=$(PNR_LOGS)/$*.$$step.log; \
	  if [ -n "$$failed" ]; then \
	    echo "FAIL: $$step-$* (not run, $$failed failed)"; result="$$result$${result:+, }$$step not run"; continue; \
	  fi; \
	  start=$$(date +%s); kept=; \
	  [ $$step = pnr ] && kept="-o synth-unit"; \
	  if $(MAKE) --no-print-directory $$step-unit $$kept UNIT=$(call pnr_unit,$*) \
	      UNIT_PARAMS="$(PNR_PARAMS_$*)" UNIT_RUN=$* NUM_CORES=$(PNR_CORES) >$$log 2>&1; then \
	    outcome=PASS; \
	  else \
	    outcome=FAIL; failed=$$step; \
	  fi; \
	  seconds=$$(( $$(date +%s) - start )); \
	  echo "$$outcome: $$step-$* ($$((seconds / 60)) min $$((seconds % 60)) s, log $$log)"; \
	  result="$$result$${result:+, }$$step $$outcome"; \
	done; \
	echo "$$result" >$(PNR_LOGS)/$*.result; \
	[ -z "$$failed" ]

# Layout tables of doc/timing.rst from the flow's reports of these units
LAYOUT_UNITS ?= memc_regs memc_fbm memc_axi_rd memc_axi_wr memc_cadence memc_dec_link memc_gmf memc_vpost \
  memc_in_writer memc_seq memc_me memc_tile_cache_small memc_tile_cache_sets16 memc_tile_cache memc_proc_sets8 \
  memc_upconv_sets8 memc_reset_sync
layout-report:
	@if python3 scripts/layout_table.py doc/timing.rst $(BUILD)/pnr $(LAYOUT_UNITS); then \
	  echo "PASS: layout-report"; else echo "FAIL: layout-report"; exit 1; fi

# Gate-level simulation of the routed small tile cache with its unit testbench,
# after make pnr-unit UNIT=memc_tile_cache UNIT_PARAMS="Ways 4 Sets 8 Lookahead 32"
# UNIT_RUN=memc_tile_cache_small
GLS_BENCH := tb_memc_tile_cache_small.bench
GLS_PORTS := $(addprefix $(GLS_BENCH).dut.,pass_ready blk_ready win_valid mem_valid idle)
GLS_COMMA := ,
GLS_CONTROL := {$(subst $() ,$(GLS_COMMA),$(GLS_PORTS))}
gls-cache:
	@if $(GLS) tb_memc_tile_cache_small $(GLS_BENCH) memc_tile_cache \
	    $(BUILD)/pnr/memc_tile_cache_small/results/asap7/memc_tile_cache/base/6_final.v \
	    $(BUILD)/gls/memc_tile_cache_small "$(GLS_CONTROL)" dv/unit/common/memc_tb_pkg.sv dv/unit/cache/tb_memc_tile_cache.sv; then \
	  echo "PASS: gls-cache"; else echo "FAIL: gls-cache"; exit 1; fi

# Gate-level run of the whole converter. It takes memc_gls_small, the
# converter with 8 cache sets, 4 ways and a look-ahead of 32
# (syn/gls/memc_gls_small.sv), which needs less memory and time than the full
# size. GLS_DUT=memc_top takes the full size.
# gls-top runs the top-level test GLS_TEST on its synthesized netlist from
# unknown values, with the harness's own checks, known control outputs from
# the first reset on and a monitor of every flop with a reset. gls-flops then
# fails if one of those flops went unknown outside syn/gls/reset_exceptions.tsv.
GLS_DUT ?= memc_gls_small
GLS_TEST ?= coloc
GLS_CONFIG := $(if $(filter memc_top,$(GLS_DUT)),$(TOP_CONFIG),syn/gls/$(GLS_DUT).mk)
GLS_SYNTH_DIR := $(BUILD)/syn/$(GLS_DUT)
GLS_NETLIST := $(GLS_SYNTH_DIR)/results/asap7/$(GLS_DUT)/base/1_2_yosys.v
GLS_TOP_DIR := $(BUILD)/gls/$(GLS_DUT)_$(GLS_TEST)
GLS_FLOPS_DIR := $(BUILD)/gls/$(GLS_DUT)_flops

# The harness reads the requests and responses of the buffer manager, so its
# module keeps the ports of the RTL in this netlist. Every other module that
# synthesis keeps then keeps them too, and no logic crosses them.
GLS_PROBED := memc_fbm

gls-synth:
	@if $(GLS_SYNTH) $(GLS_CONFIG) $(GLS_SYNTH_DIR) $(GLS_PROBED); then echo "PASS: gls-synth"; else echo "FAIL: gls-synth"; exit 1; fi

gls-top:
	@if python3 scripts/reset_flops.py generate $(GLS_NETLIST) $(GLS_DUT) memc_gls_top.u_memc_0 $(GLS_FLOPS_DIR) \
	    && GLS_MONITOR=$(GLS_FLOPS_DIR)/memc_gls_flops.sv $(GLS_TOP) $(GLS_DUT) $(GLS_NETLIST) $(GLS_TOP_DIR) $(GLS_TEST); then \
	  echo "PASS: gls-top"; else echo "FAIL: gls-top"; exit 1; fi

gls-flops:
	@if python3 scripts/reset_flops.py judge $(GLS_FLOPS_DIR) $(GLS_TOP_DIR)/sim.log syn/gls/reset_exceptions.tsv; then \
	  echo "PASS: gls-flops"; else echo "FAIL: gls-flops"; exit 1; fi

# MACHINE
tools-check:
	@status=0; \
	for program in $(TOOL_PROGRAMS) $(OPEN_PROGRAMS); do \
	  if command -v $$program >/dev/null; then \
	    echo "PASS: tool-$$program"; \
	  else \
	    echo "FAIL: tool-$$program (not on PATH)"; status=1; \
	  fi; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
