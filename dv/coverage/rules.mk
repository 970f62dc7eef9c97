# LINE AND BRANCH COVERAGE
# Every unit testbench and the top-level testbench are built under Verilator with line, branch
# and user coverage and run with their CI arguments from random register values. The data is
# merged and checked against the target of 90% of the RTL's lines and branches. A testbench that
# does not build or fails a run leaves a .failed file, and the check then fails.
COV_BUILD   := $(BUILD)/coverage
COV_TARGET  := 90
COV_SEED    := 1
COV_JOBS    ?= 2
COV_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
  --x-assign unique --x-initial unique --coverage-line --coverage-user --build-jobs $(COV_JOBS) \
  -CFLAGS -std=c++17 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_RUN_FLAGS = +verilator+seed+$(COV_SEED) +verilator+rand+reset+2

# name, file list, top, extra build arguments
COV_BENCHES := common mmul2 mmul8 bnalu core core_ecc qmgr regs keystore entropy sched guard divstep \
  keygen top
COV_common   := dv/common/tb.f tb_common
COV_mmul2     = dv/mmul/tb.f tb_srg_mmul +define+TB_NUM_PE=2 $(MMUL_DEFINES) $(abspath $(MODEL_LIB))
COV_mmul8     = dv/mmul/tb.f tb_srg_mmul +define+TB_NUM_PE=8 $(MMUL_DEFINES) $(abspath $(MODEL_LIB))
COV_bnalu    := dv/bnalu/bnalu.f tb_bnalu
COV_core      = dv/core/core_tb.f tb_srg_core $(abspath $(MODEL_LIB))
COV_qmgr     := dv/qmgr/qmgr_tb.f tb_qmgr
COV_regs     := dv/regs/regs.f tb_regs $(abspath dv/regs/regs_header.c)
COV_keystore := dv/keystore/keystore.f tb_keystore
COV_entropy  := dv/keystore/entropy.f tb_entropy
COV_sched    := dv/sched/sched.f tb_sched
COV_guard    := dv/guard/guard.f tb_guard
COV_divstep   = $(DIVSTEP_FILES) $(DIVSTEP_TOP)
COV_core_ecc  = $(CORE_ECC_FILES) $(CORE_ECC_TOP)
COV_keygen    = $(KEYGEN_BUILD)/keygen.f tb_keygen $(abspath $(KEYGEN_ECC).so) \
  -LDFLAGS -Wl,-rpath,$(abspath $(KEYGEN_BUILD))
COV_top       = dv/top/tb_top.f tb_top $(abspath $(TOP_TLM_LIB).so) \
  -LDFLAGS -Wl,-rpath,$(abspath $(TOP_BUILD))

# The top level is measured on the two-core build of the testbench, with its RSA and host tests
# from the CI set. Its ECC and key-generation tests are left out, because this build runs about
# 3,000 cycles a second under Verilator with coverage and one P-256 signature takes about 900,000.
# The reference model is linked as a library, because Verilator would compile its C files as C++.
COV_TOP_TESTS = $(TOP_TESTS_SMALL)

# plusargs and the line each run must print
COV_RUNS_common   := pass
COV_RUNS_mmul2    := pass
COV_RUNS_mmul8    := pass
COV_RUNS_bnalu    := pass
COV_RUNS_core     := pass
COV_RUNS_qmgr     := pass
COV_RUNS_regs     := pass
COV_RUNS_keystore := pass
COV_RUNS_entropy  := pass
COV_RUNS_sched    := pass
COV_RUNS_guard    := pass
COV_RUNS_divstep  := pass
COV_RUNS_core_ecc := pass
COV_RUNS_keygen   := pass reset_in_steps
COV_RUNS_top       = $(COV_TOP_TESTS)
COV_ARGS_bnalu      = +vectors=$(abspath $(BNALU_BUILD)/vectors.hex)
COV_ARGS_core       = +cases=$(abspath $(CORE_TB_BUILD)/cases_ci.txt)
COV_ARGS_divstep    = +cases=$(abspath $(DIVSTEP_CASES))
COV_ARGS_core_ecc   = +cases=$(abspath $(CORE_ECC_BUILD)/cases_ci.txt)
COV_ARGS_keygen     = +cases=$(abspath $(COV_KEYGEN_CASES)/$(1)) $(if $(filter-out pass,$(1)),+test=$(1))
COV_ARGS_top        = +test=$(1) +fixtures=$(abspath $(TOP_FIXTURES)) \
  +ecc_fixtures=$(abspath $(TOP_ECC_FIXTURES)) $(TOP_SIM_ARGS)
COV_PASS_common     := ^tb_common: PASS
COV_PASS_mmul2      := passed, 0 failed
COV_PASS_mmul8      := passed, 0 failed
COV_PASS_bnalu      := ^bnalu: [0-9]* passed, 0 failed
COV_PASS_core       := ^core: [0-9]* passed, 0 failed
COV_PASS_qmgr       := ^qmgr: PASS
COV_PASS_regs       := ^regs: [0-9]* passed, 0 failed
COV_PASS_keystore   := ^keystore: [0-9]* passed, 0 failed
COV_PASS_entropy    := ^entropy: [0-9]* passed, 0 failed
COV_PASS_sched      := ^sched: [0-9]* passed, 0 failed
COV_PASS_guard      := ^guard: [0-9]* passed, 0 failed
COV_PASS_divstep    := ^divstep: [0-9]* passed, 0 failed
COV_PASS_core_ecc   := ^core_ecc: [0-9]* jobs, [0-9]* passed, 0 failed
COV_PASS_keygen     := ^keygen: [0-9]* passed, 0 failed
COV_PASS_top         = ^$(1): [0-9]* passed, 0 failed

# Inputs made by other rules. They are made from the recipe, because those rules are read after
# this file.
COV_INPUTS_mmul2   = $(MODEL_LIB)
COV_INPUTS_mmul8   = $(MODEL_LIB)
COV_INPUTS_core    = $(MODEL_LIB) $(CORE_TB_BUILD)/cases_ci.txt
COV_INPUTS_bnalu   = $(BNALU_BUILD)/vectors.hex
COV_INPUTS_divstep = $(DIVSTEP_CASES)
COV_INPUTS_core_ecc = $(CORE_ECC_BUILD)/cases_ci.txt
COV_INPUTS_keygen  = $(KEYGEN_BUILD)/keygen.f $(KEYGEN_ECC).so \
  $(foreach run,$(COV_RUNS_keygen),$(COV_KEYGEN_CASES)/$(run)/rsa_e3.hex)
COV_INPUTS_top     = $(TOP_FIXTURES) $(TOP_ECC_FIXTURES) $(TOP_TLM_LIB).so

# Each run of the key generator writes its keys into its case folder, so every run has a folder
# of its own, apart from the one of test-keygen.
COV_KEYGEN_CASES := $(COV_BUILD)/keygen/cases

$(COV_KEYGEN_CASES)/%/rsa_e3.hex: dv/keygen/keygen_cases.py
	@mkdir -p $(@D)
	$(KEYGEN_PYTHON) $< cases $(@D) --seed $(KEYGEN_SEED)

# One build per testbench, then one target per run, so that runs of one testbench can go in
# parallel.
$(COV_BUILD)/%.built: FORCE
	@mkdir -p $(COV_BUILD)/$*; rm -f $@ $(COV_BUILD)/$*.done $(COV_BUILD)/$*.failed \
	  $(COV_BUILD)/$*/*.dat
	@$(if $(COV_INPUTS_$*),$(MAKE) --no-print-directory $(COV_INPUTS_$*))
	@if $(VERILATOR) $(COV_VERILATOR_FLAGS) -f $(word 1,$(COV_$*)) --top-module $(word 2,$(COV_$*)) \
	    $(wordlist 3,99,$(COV_$*)) --Mdir $(COV_BUILD)/$*/obj -o Vtb > $(COV_BUILD)/$*/build.log 2>&1; \
	  then echo "coverage: $* built"; \
	  else echo "coverage: $* does not build (log $(COV_BUILD)/$*/build.log)"; \
	    echo build > $(COV_BUILD)/$*.failed; fi
	@touch $@

# Runs of a testbench are made by a second make, because the lists of top-level tests are read
# after this file. The stem of a run is BENCH/RUN.
cov_bench = $(firstword $(subst /, ,$(1)))

$(COV_BUILD)/%.done: $(COV_BUILD)/%.built
	@$(MAKE) --no-print-directory $(addprefix $(COV_BUILD)/$*/,$(addsuffix .ran,$(COV_RUNS_$*)))
	@touch $@

$(COV_BUILD)/%.ran: FORCE
	@rm -f $@; if grep -qs '^build$$' $(COV_BUILD)/$(call cov_bench,$*).failed; then true; \
	elif $(COV_BUILD)/$(call cov_bench,$*)/obj/Vtb $(COV_RUN_FLAGS) \
	    $(call COV_ARGS_$(call cov_bench,$*),$(notdir $*)) \
	    +verilator+coverage+file+$(COV_BUILD)/$*.dat > $(COV_BUILD)/$*.log 2>&1; \
	    grep -aq "$(call COV_PASS_$(call cov_bench,$*),$(notdir $*))" $(COV_BUILD)/$*.log; then \
	  echo "coverage: $(subst /, ,$*) passed"; \
	else echo "coverage: $(subst /, ,$*) failed (log $(COV_BUILD)/$*.log)"; \
	  echo $(notdir $*) >> $(COV_BUILD)/$(call cov_bench,$*).failed; fi
	@touch $@

.PHONY: coverage
coverage: $(addprefix $(COV_BUILD)/,$(addsuffix .done,$(COV_BENCHES)))
	verilator_coverage -write $(COV_BUILD)/merged.dat $(COV_BUILD)/*/*.dat
	python3 dv/coverage/coverage.py $(COV_BUILD)/merged.dat --target $(COV_TARGET) \
	  --exclusions dv/coverage/exclusions.tsv --cover-points dv/coverage/cover_points.txt \
	  --build $(COV_BUILD) --benches "$(COV_BENCHES)"
