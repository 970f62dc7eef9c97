# CORE ECC TESTBENCH
CORE_ECC_BUILD        := $(BUILD)/core_ecc
CORE_ECC_FILES        := dv/core_ecc/core_ecc_tb.f
CORE_ECC_TOP          := tb_srg_core_ecc
CORE_ECC_SEED         := 1
CORE_ECC_CI_PRIVATE   ?= 10
CORE_ECC_FULL_PRIVATE ?= 50
CORE_ECC_PYTHON       ?= python3
CORE_ECC_SCRIPTS      := dv/core_ecc/cases.py dv/core_ecc/ecc_ref.py dv/core_ecc/eccseq_model.py \
  dv/core_ecc/check_early_ends.py rtl/core/gen/ecc_curves.py rtl/core/gen/eccseq_asm.py
CORE_ECC_SOURCES      := dv/core_ecc/tb_srg_core_ecc.sv $(CORE_ECC_FILES) rtl/core/core.f \
  $(shell cat rtl/core/core.f 2>/dev/null)

CORE_ECC_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Wno-MULTIDRIVEN --x-assign unique --x-initial unique -j 2

# Keys, hashes and entropy are drawn from the seed, and every case is run on the program
# model before it is written.
$(CORE_ECC_BUILD)/cases_ci.txt: $(CORE_ECC_SCRIPTS)
	@mkdir -p $(@D)
	cd dv/core_ecc && $(CORE_ECC_PYTHON) cases.py $(abspath $@) --seed $(CORE_ECC_SEED) --set ci \
	  --private $(CORE_ECC_CI_PRIVATE)

# The mutants run two random private jobs a curve beside the directed cases.
$(CORE_ECC_BUILD)/cases_short.txt: $(CORE_ECC_SCRIPTS)
	@mkdir -p $(@D)
	cd dv/core_ecc && $(CORE_ECC_PYTHON) cases.py $(abspath $@) --seed $(CORE_ECC_SEED) --set ci \
	  --private 2

$(CORE_ECC_BUILD)/cases_full.txt: $(CORE_ECC_SCRIPTS)
	@mkdir -p $(@D)
	cd dv/core_ecc && $(CORE_ECC_PYTHON) cases.py $(abspath $@) --seed $(CORE_ECC_SEED) \
	  --set full --private $(CORE_ECC_FULL_PRIVATE)

# $(call core_ecc_sim,CASES,LOG)
core_ecc_sim = $(call sim_run,$(CORE_ECC_FILES),$(CORE_ECC_TOP),$(CORE_ECC_SEED),+cases=$(1)) \
  > $(2) 2>&1 || { grep -av '^\s*Time:' $(2) | tail -40; exit 1; }; \
  grep -ah "core ecc cycles\|passed" $(2); grep -aq "^core_ecc: [0-9]* jobs, [0-9]* passed, 0 failed" $(2)

.PHONY: test-core-ecc test-core-ecc-sim test-core-ecc-short test-core-ecc-full test-core-ecc-verilator check-programs check-early-ends \
  ecc-rom check-ecc-rom
# The program table must never load a result register by a transfer, which the sequencer does
# not track, so the table is checked before the cases run.
test-core-ecc-sim: $(CORE_ECC_BUILD)/cases_ci.txt $(CORE_ECC_SOURCES)
	cd dv/core_ecc && $(CORE_ECC_PYTHON) check_programs.py --table-only
	@$(call core_ecc_sim,$(CORE_ECC_BUILD)/cases_ci.txt,$(CORE_ECC_BUILD)/sim.log)

test-core-ecc-short: $(CORE_ECC_BUILD)/cases_short.txt $(CORE_ECC_SOURCES)
	cd dv/core_ecc && $(CORE_ECC_PYTHON) check_programs.py --table-only
	@$(call core_ecc_sim,$(CORE_ECC_BUILD)/cases_short.txt,$(CORE_ECC_BUILD)/sim_short.log)

test-core-ecc-full: $(CORE_ECC_BUILD)/cases_full.txt $(CORE_ECC_SOURCES)
	@$(call core_ecc_sim,$(CORE_ECC_BUILD)/cases_full.txt,$(CORE_ECC_BUILD)/sim_full.log)

$(CORE_ECC_BUILD)/verilator/Vtb: $(CORE_ECC_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(CORE_ECC_VERILATOR_FLAGS) -f $(CORE_ECC_FILES) --top-module $(CORE_ECC_TOP) \
	  --Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Under Verilator the core starts from random register values, so reset alone must set it up.
test-core-ecc-verilator: $(CORE_ECC_BUILD)/verilator/Vtb $(CORE_ECC_BUILD)/cases_ci.txt
	$< +cases=$(CORE_ECC_BUILD)/cases_ci.txt +verilator+seed+$(CORE_ECC_SEED) \
	  +verilator+rand+reset+2 > $(CORE_ECC_BUILD)/verilator.log 2>&1 \
	  || { tail -40 $(CORE_ECC_BUILD)/verilator.log; exit 1; }
	@grep -ah "core ecc cycles\|passed" $(CORE_ECC_BUILD)/verilator.log
	@grep -aq "^core_ecc: [0-9]* jobs, [0-9]* passed, 0 failed" $(CORE_ECC_BUILD)/verilator.log

# The programs on the word-level model against Python's cryptography, every curve.
check-programs:
	cd dv/core_ecc && $(CORE_ECC_PYTHON) check_programs.py --curves P256,X25519,P384,P521 --count 2

# The ECC early-end formulas of RSA operation costs against the program model, two to eight PEs.
check-early-ends:
	cd dv/core_ecc && $(CORE_ECC_PYTHON) check_early_ends.py --pe 2,3,4,5,6,7,8

# PROGRAM AND CONSTANT TABLES
ECC_TABLES := rtl/core/srg_eccseq_rom.sv:rtl/core/gen/eccseq_asm.py \
  rtl/core/srg_ecc_curves_pkg.sv:rtl/core/gen/ecc_curves.py

ecc-rom:
	$(foreach pair,$(ECC_TABLES),python3 $(word 2,$(subst :, ,$(pair))) > $(word 1,$(subst :, ,$(pair))) && \
	  verible-verilog-format --inplace $(word 1,$(subst :, ,$(pair))) &&) true

check-ecc-rom:
	mkdir -p $(BUILD)/rom
	$(foreach pair,$(ECC_TABLES),python3 $(word 2,$(subst :, ,$(pair))) \
	  > $(BUILD)/rom/$(notdir $(word 1,$(subst :, ,$(pair)))) && \
	  verible-verilog-format --inplace $(BUILD)/rom/$(notdir $(word 1,$(subst :, ,$(pair)))) && \
	  diff -q $(word 1,$(subst :, ,$(pair))) $(BUILD)/rom/$(notdir $(word 1,$(subst :, ,$(pair)))) &&) true

lint: check-ecc-rom

TESTS += test-core-ecc

# The coverage run checks its own cases too, so it runs with the tests rather than after them,
# and beside the run on the simulator.
test-core-ecc: test-core-ecc-sim verilator-core_ecc
