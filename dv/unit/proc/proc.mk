# DESIGN FILES
UNIT_PROC_RTL := $(UNIT_COMMON_RTL) $(sort $(wildcard rtl/memc_deint*.sv rtl/memc_nr*.sv))
UNIT_PROC_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/proc/tb_memc_proc.sv dv/unit/proc/tb_memc_proc_dpi.cpp

unit_deint_RTL := $(UNIT_PROC_RTL)
unit_deint_TB := $(UNIT_PROC_TB)
unit_deint_DUT := memc_deint
unit_deint_SUMMARY := beats|latency|table indices|gains

unit_nr_RTL := $(UNIT_PROC_RTL)
unit_nr_TB := $(UNIT_PROC_TB)
unit_nr_DUT := memc_nr
unit_nr_SUMMARY := beats|latency|gains

# The pass testbench links the model, whose files need one another for the
# tile packing and the record layout.
unit_proc_DPI := dv/unit/proc/tb_memc_proc_pass_dpi.cpp \
  $(filter-out %selftest.cpp,$(sort $(wildcard dv/model/memc_model*.cpp)))
unit_proc_RTL := $(UNIT_PROC_RTL) $(sort $(wildcard rtl/memc_tile_cache*.sv rtl/memc_proc*.sv)) \
  rtl/memc_eroded_read.sv \
  $(UNIT_MACRO_MODELS)
unit_proc_TB := dv/unit/common/memc_tb_pkg.sv dv/unit/proc/tb_memc_proc_pass.sv $(unit_proc_DPI)
unit_proc_DUT := memc_proc
unit_proc_SUMMARY := passes|pass cycles|cycles per block|error beats|resets|samples|noise power down|mean drift

# TESTS
unit-deint_SPEC := deint tb_memc_deint 1 2 3 4
unit-nr_SPEC := nr tb_memc_nr 1 2 3 4
unit-proc_SPEC := proc tb_memc_proc_pass 1 2 3
unit-proc-long_SPEC := proc tb_memc_proc_pass 4
unit-proc-long_ARGS := +long
unit-proc-nr-drift_SPEC := proc tb_memc_proc_pass 5
unit-proc-nr-drift_ARGS := +noise

# A whole 4K picture and 256 pictures of the noise run take minutes.
unit-proc-long unit-proc-long-vl: UNIT_TIMEOUT := 3600
unit-proc-nr-drift unit-proc-nr-drift-vl: UNIT_TIMEOUT := 1800

UNIT_PROC_TESTS := unit-deint unit-nr unit-proc unit-proc-long unit-proc-nr-drift
UNIT_PROC_ALL := $(UNIT_PROC_TESTS) $(addsuffix -vl,$(UNIT_PROC_TESTS))

# The Verilator twins of the two long runs repeat their checks and figures, so
# they run in make figures and not in CI.
UNIT_FIGURES += unit-proc-long-vl unit-proc-nr-drift-vl

# unit_tests and unit_binary are the templates of dv/unit/unit.mk, which
# includes this file after defining them.
$(foreach test,$(UNIT_PROC_TESTS),$(eval $(call unit_tests,$(test))))
$(eval $(call unit_binary,tb_memc_deint,unit_deint))
$(eval $(call unit_binary,tb_memc_nr,unit_nr))
$(eval $(call unit_binary,tb_memc_proc_pass,unit_proc))
$(UNIT_BUILD)/vl/tb_memc_proc_pass/Vtb_memc_proc_pass: dv/model/memc_model.h

UNIT_SIM_TESTS += $(UNIT_PROC_TESTS)
UNIT_VL_TESTS += $(addsuffix -vl,$(UNIT_PROC_TESTS))
UNIT_TESTS += $(UNIT_PROC_ALL)

.PHONY: $(UNIT_PROC_ALL) $(addprefix build-,$(UNIT_PROC_ALL))

unit-build: $(addprefix build-,$(UNIT_PROC_ALL))
