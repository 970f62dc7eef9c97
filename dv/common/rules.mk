# COMMON CELLS UNIT TEST
# Each simulator runs the testbench twice: RAMs in flops, and RAMs on the macro models. The
# Verilator runs start every register from a random value.
COMMON_BUILD  := $(BUILD)/common
COMMON_FILES  := dv/common/tb.f
COMMON_TOP    := tb_common
COMMON_SEED   := 1
COMMON_SOURCES = $(COMMON_FILES) $(shell cat rtl/common.f rtl/sram_models.f) \
  $(filter %.sv,$(shell cat $(COMMON_FILES)))

# $(call common_check,LOG): the run must end in the testbench's pass line
common_check = grep -q "^tb_common: PASS" $(1) || { tail -30 $(1); exit 1; }

.PHONY: test-common test-common-sim test-common-verilator
TESTS += test-common

test-common: test-common-sim test-common-verilator

test-common-sim: $(COMMON_SOURCES)
	@mkdir -p $(COMMON_BUILD)
	$(call sim_run,$(COMMON_FILES),$(COMMON_TOP),$(COMMON_SEED),) \
	  > $(COMMON_BUILD)/sim_flops.log 2>&1 || { tail -30 $(COMMON_BUILD)/sim_flops.log; exit 1; }
	$(call common_check,$(COMMON_BUILD)/sim_flops.log)
	$(call sim_run,$(COMMON_FILES),$(COMMON_TOP),$(COMMON_SEED),+define+SRG_SRAM_MACROS) \
	  > $(COMMON_BUILD)/sim_macros.log 2>&1 || { tail -30 $(COMMON_BUILD)/sim_macros.log; exit 1; }
	$(call common_check,$(COMMON_BUILD)/sim_macros.log)

# Verilator's runs are those of the coverage build (dv/coverage/rules.mk).
test-common-verilator: verilator-common verilator-common_macros
