# DESIGN FILES
unit_declink_RTL := $(UNIT_COMMON_RTL) rtl/memc_dec_link.sv
unit_declink_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/declink/tb_memc_dec_link.sv
unit_declink_DUT := memc_dec_link
unit_declink_SUMMARY := records sent|decisions taken|strays|link errors|resets

# Directed runs of the changes in and out of stripe mode
unit_declink_switch_RTL := $(unit_declink_RTL)
unit_declink_switch_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/declink/tb_memc_dec_link_switch.sv
unit_declink_switch_DUT := memc_dec_link
unit_declink_switch_SUMMARY := switches|reset records

# Directed runs of the statistics link's restart bit and of the drop of owed
# records
unit_statslink_RTL := $(UNIT_COMMON_RTL) rtl/memc_stats_link.sv
unit_statslink_TB := dv/unit/declink/tb_memc_stats_link.sv
unit_statslink_DUT := memc_stats_link
unit_statslink_SUMMARY := stats link

# TESTS
unit-declink_SPEC := declink tb_memc_dec_link 1 2 3 4
unit-declink-switch_SPEC := declink_switch tb_memc_dec_link_switch 1 2
unit-stats-link_SPEC := statslink tb_memc_stats_link 1 2

UNIT_DECLINK_TESTS := unit-declink unit-declink-switch unit-stats-link
UNIT_DECLINK_ALL := $(UNIT_DECLINK_TESTS) $(addsuffix -vl,$(UNIT_DECLINK_TESTS))

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_DECLINK_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_dec_link,unit_declink))
$(eval $(call unit_binary,tb_memc_dec_link_switch,unit_declink_switch))
$(eval $(call unit_binary,tb_memc_stats_link,unit_statslink))

UNIT_SIM_TESTS += $(UNIT_DECLINK_TESTS)
UNIT_TESTS += $(UNIT_DECLINK_ALL)

.PHONY: $(UNIT_DECLINK_ALL) $(addprefix build-,$(UNIT_DECLINK_ALL))

unit-build: $(addprefix build-,$(UNIT_DECLINK_ALL))

# MESSAGE MODEL
# Not in CI. model-declink runs the model of the decision link, about a
# minute on two threads, and fails past five minutes or when a cover of the
# model is not hit. model-declink-rules runs it once per rule switch set
# false, with the covers taken out, and passes only if each of those runs
# fails with the error listed beside its switch.
DECLINK_MODEL_BUILD := $(BUILD)/declink-model
DECLINK_MODEL_THREADS ?= 2
DECLINK_MODEL_RUMUR = rumur --threads $(DECLINK_MODEL_THREADS) --deadlock-detection off
DECLINK_MODEL_SWITCHES := \
  SettleAtRestart:follower.leaves.and.owes.nothing.*violated \
  KeepReceived:decided.unlike \
  FilterBeforeLeave:drops.its.own.decisions \
  ApplyAhead:follower.leaves.and.owes.nothing.*violated \
  LeaveWhenSynced:follower.leaves.and.owes.nothing.*violated \
  ResetRecord:follower.leaves.and.owes.nothing.*violated \
  FlagAfterLeave:former.leader.settles.what.it.owes.*violated \
  DropAfterSettle:settled.pictures.are.sent.or.dropped.*violated \
  SettleHeldAtReset:follower.leaves.and.owes.nothing.*violated \
  StatsResetRecord:leader.leaves.and.owes.nothing.*violated \
  ResetBitKept:leader.leaves.and.owes.nothing.*violated

.PHONY: model model-declink model-declink-rules

model: model-declink

model-declink:
	@mkdir -p $(DECLINK_MODEL_BUILD)
	@if $(DECLINK_MODEL_RUMUR) dv/unit/declink/declink.m --output $(DECLINK_MODEL_BUILD)/declink.c \
	      > $(DECLINK_MODEL_BUILD)/declink.log 2>&1 \
	    && gcc -O2 -mcx16 -o $(DECLINK_MODEL_BUILD)/declink $(DECLINK_MODEL_BUILD)/declink.c -lpthread >> $(DECLINK_MODEL_BUILD)/declink.log 2>&1 \
	    && timeout 300 $(DECLINK_MODEL_BUILD)/declink >> $(DECLINK_MODEL_BUILD)/declink.log 2>&1 \
	    && grep -q "No error found" $(DECLINK_MODEL_BUILD)/declink.log; then \
	  grep -E "states, " $(DECLINK_MODEL_BUILD)/declink.log; echo "PASS: model-declink"; \
	else \
	  tail -n 30 $(DECLINK_MODEL_BUILD)/declink.log; echo "FAIL: model-declink (log $(DECLINK_MODEL_BUILD)/declink.log)"; exit 1; \
	fi

# The runs keep going after one of them misses, so that every switch is listed.
# A cover that is not hit would stop a run before its liveness check, which is
# why the switch runs go without them.
model-declink-rules:
	@fail=0; \
	for entry in $(DECLINK_MODEL_SWITCHES); do \
	  name=$${entry%%:*}; want=$${entry#*:}; dir=$(DECLINK_MODEL_BUILD)/$$name; \
	  mkdir -p $$dir; \
	  sed -e "s/^  $$name: true;/  $$name: false;/" -e '/^ *cover "/d' dv/unit/declink/declink.m > $$dir/declink.m; \
	  if ! grep -q "^  $$name: false;" $$dir/declink.m; then \
	    echo "FAIL: $$name not found in the model"; fail=1; continue; \
	  fi; \
	  if $(DECLINK_MODEL_RUMUR) $$dir/declink.m --output $$dir/declink.c > $$dir/declink.log 2>&1 \
	      && gcc -O2 -mcx16 -o $$dir/declink $$dir/declink.c -lpthread >> $$dir/declink.log 2>&1; then \
	    timeout 300 $$dir/declink >> $$dir/declink.log 2>&1; rc=$$?; \
	  else \
	    rc=0; \
	  fi; \
	  if [ $$rc -eq 1 ] && grep -q "error(s) found" $$dir/declink.log && grep -Eq "$$want" $$dir/declink.log; then \
	    echo "PASS: $$name fails as expected ($$want)"; \
	  else \
	    echo "FAIL: $$name (exit $$rc, log $$dir/declink.log)"; fail=1; \
	  fi; \
	done; \
	exit $$fail
