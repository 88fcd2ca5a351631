# DESIGN FILES
unit_declink_RTL := $(UNIT_COMMON_RTL) rtl/memc_dec_link.sv
unit_declink_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/declink/tb_memc_dec_link.sv
unit_declink_DUT := memc_dec_link
unit_declink_SUMMARY := records sent|decisions taken|strays|link errors|resets

# Directed runs of the changes in and out of stripe mode
unit_declink_switch_RTL := $(unit_declink_RTL)
unit_declink_switch_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/declink/tb_memc_dec_link_switch.sv
unit_declink_switch_DUT := memc_dec_link
unit_declink_switch_SUMMARY := switches

# TESTS
unit-declink_SPEC := declink tb_memc_dec_link 1 2 3 4
unit-declink-switch_SPEC := declink_switch tb_memc_dec_link_switch 1 2

UNIT_DECLINK_TESTS := unit-declink unit-declink-switch
UNIT_DECLINK_ALL := $(UNIT_DECLINK_TESTS) $(addsuffix -vl,$(UNIT_DECLINK_TESTS))

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_DECLINK_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_dec_link,unit_declink))
$(eval $(call unit_binary,tb_memc_dec_link_switch,unit_declink_switch))

UNIT_SIM_TESTS += $(UNIT_DECLINK_TESTS)
UNIT_TESTS += $(UNIT_DECLINK_ALL)

.PHONY: $(UNIT_DECLINK_ALL) $(addprefix build-,$(UNIT_DECLINK_ALL))

unit-build: $(addprefix build-,$(UNIT_DECLINK_ALL))

# MESSAGE MODEL
# Not in CI. The model of the decision link runs in about two minutes on two
# threads.
DECLINK_MODEL_BUILD := $(BUILD)/declink-model
DECLINK_MODEL_THREADS ?= 2

.PHONY: model model-declink

model: model-declink

model-declink:
	@mkdir -p $(DECLINK_MODEL_BUILD)
	@if rumur --threads $(DECLINK_MODEL_THREADS) dv/unit/declink/declink.m --output $(DECLINK_MODEL_BUILD)/declink.c \
	      > $(DECLINK_MODEL_BUILD)/declink.log 2>&1 \
	    && gcc -O2 -mcx16 -o $(DECLINK_MODEL_BUILD)/declink $(DECLINK_MODEL_BUILD)/declink.c -lpthread >> $(DECLINK_MODEL_BUILD)/declink.log 2>&1 \
	    && timeout 600 $(DECLINK_MODEL_BUILD)/declink >> $(DECLINK_MODEL_BUILD)/declink.log 2>&1 \
	    && grep -q "No error found" $(DECLINK_MODEL_BUILD)/declink.log; then \
	  grep -E "states, " $(DECLINK_MODEL_BUILD)/declink.log; echo "PASS: model-declink"; \
	else \
	  tail -n 30 $(DECLINK_MODEL_BUILD)/declink.log; echo "FAIL: model-declink (log $(DECLINK_MODEL_BUILD)/declink.log)"; exit 1; \
	fi
