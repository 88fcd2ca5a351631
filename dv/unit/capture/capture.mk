# DESIGN FILES
# The capture side of the sequencer, against stand-ins of the arbiter, the
# buffer manager, the capture writer, the registers and the decision link
unit_seqcap_RTL := $(UNIT_COMMON_RTL) rtl/memc_seq_capture.sv
unit_seqcap_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/capture/tb_memc_seq_capture.sv
unit_seqcap_DUT := memc_seq_capture
unit_seqcap_SUMMARY := seq capture

# TESTS
unit-seq-capture_SPEC := seqcap tb_memc_seq_capture 1 2 3 4

UNIT_SEQCAP_TESTS := unit-seq-capture
UNIT_SEQCAP_ALL := $(UNIT_SEQCAP_TESTS) $(addsuffix -vl,$(UNIT_SEQCAP_TESTS))

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_SEQCAP_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_seq_capture,unit_seqcap))

UNIT_SIM_TESTS += $(UNIT_SEQCAP_TESTS)
UNIT_TESTS += $(UNIT_SEQCAP_ALL)

.PHONY: $(UNIT_SEQCAP_ALL) $(addprefix build-,$(UNIT_SEQCAP_ALL))

unit-build: $(addprefix build-,$(UNIT_SEQCAP_ALL))
